// Cover points of the weather classifier, bound into kl_weather
module kl_weather_cov
  import kl_pkg::*;
#(
    parameter int WEATHER_EN = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [LANES*CANDS-1:0]            entry_valid,
    input logic [LANES*CANDS-1:0]            entry_soft,
    input logic [LANES*CANDS-1:0][BIN_W-1:0] entry_bin,
    input logic                              probe_valid,
    input logic                              probe_soft,
    input logic [        BIN_W:0]            probe_low,
    input logic [        BIN_W:0]            probe_high,
    input logic [            4:0]            fog_k,
    input logic                              prev_valid,
    input logic                              rain_suppressed,
    input logic                              launch,
    input logic [   CAND_IDX_W:0]            survive_count
);

  localparam bit WEATHER = WEATHER_EN != 0;

  logic [LANE_W:0] layer;
  logic            soft_probe;
  logic            below_layer;

  // Pixels with a soft candidate within two bins of the probed one, counted here on our own
  always_comb begin
    layer = '0;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      logic hit;
      hit = 1'b0;
      for (int rank = 0; rank < CANDS; rank++) begin
        if (entry_valid[pixel*CANDS+rank] && entry_soft[pixel*CANDS+rank]
            && ({1'b0, entry_bin[pixel*CANDS+rank]} >= probe_low)
            && ({1'b0, entry_bin[pixel*CANDS+rank]} <= probe_high)) begin
          hit = 1'b1;
        end
      end
      layer = layer + (LANE_W + 1)'(hit);
    end
  end

  assign soft_probe  = WEATHER && probe_valid && probe_soft;
  assign below_layer = layer < fog_k;

  // Fog layer at the size limit and one pixel short of it
  c_fog_at_k :
  cover property (@(posedge clk) disable iff (!rst_n) soft_probe && (layer == fog_k));

  c_fog_below_k :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_probe && (fog_k > 5'd1) && (layer == fog_k - 5'd1));

  // Rain test
  c_rain_prev :
  cover property (@(posedge clk) disable iff (!rst_n) soft_probe && below_layer && prev_valid);

  c_rain_no_prev :
  cover property (@(posedge clk) disable iff (!rst_n) soft_probe && below_layer && !prev_valid);

  c_rain_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n) rain_suppressed);

  // More than four survivors
  c_slot_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
      launch && (survive_count > (CAND_IDX_W + 1)'(SLOTS)));

endmodule
