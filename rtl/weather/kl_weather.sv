// Weather classifier: candidate store, fog and rain tests, slot assignment.
// The engines fill the store while their pixels are processed. When all 16 pixel summaries are in,
// a walk over the 128 entries decides which soft candidates belong to a fog layer or are rain, and
// the slot stage sends each pixel's result as soon as its eight entries have been walked. The store
// is released for the next frame when the formatter takes pixel 15.
module kl_weather
  import kl_pkg::*;
#(
    parameter int WEATHER_EN = 1
) (
    input logic              clk,
    input logic              rst_n,
          kl_proc_if.use_    proc,
          kl_cand_if.store   cand0,
          kl_cand_if.store   cand1,
          kl_pixrec_if.src   pix,
          kl_stat_if.weather stat
);
  localparam int ENTRIES = LANES * CANDS;
  localparam int ENTRY_W = LANE_W + CAND_IDX_W;

  logic                                    store_complete;
  logic           [ENTRIES-1:0]            entry_valid;
  logic           [ENTRIES-1:0]            entry_soft;
  logic           [ENTRIES-1:0]            entry_protect;
  logic           [ENTRIES-1:0][BIN_W-1:0] entry_bin;
  kl_pixel_info_t [  LANES-1:0]            pixel_info;
  logic           [ENTRIES-1:0]            suppress;
  logic           [ENTRIES-1:0]            relabel;
  logic           [   LANE_W:0]            pixels_done;
  logic                                    rd_en;
  logic           [ENTRY_W-1:0]            rd_addr;
  kl_cand_echo_t                           rd_echo;
  logic                                    out_valid;
  kl_pixel_rec_t                           out_rec;
  logic                                    frame_taken;
  logic                                    frame_busy;
  logic                                    walk_start;

  // Frame state
  assign walk_start = store_complete && !frame_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_busy <= 1'b0;
    end else if (frame_taken) begin
      frame_busy <= 1'b0;
    end else if (walk_start) begin
      frame_busy <= 1'b1;
    end
  end

  kl_cand_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .cand0        (cand0),
      .cand1        (cand1),
      .clear        (frame_taken),
      .complete     (store_complete),
      .entry_valid  (entry_valid),
      .entry_soft   (entry_soft),
      .entry_protect(entry_protect),
      .entry_bin    (entry_bin),
      .pixel_info   (pixel_info),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .rd_echo      (rd_echo)
  );

  kl_fog_rain #(
      .WEATHER_EN(WEATHER_EN)
  ) u_fog_rain (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (walk_start),
      .clear          (frame_taken),
      .prev_valid     (proc.prev_valid),
      .fog_k          (proc.param.fog_k),
      .entry_valid    (entry_valid),
      .entry_soft     (entry_soft),
      .entry_protect  (entry_protect),
      .entry_bin      (entry_bin),
      .suppress       (suppress),
      .relabel        (relabel),
      .pixels_done    (pixels_done),
      .fog_suppressed (stat.fog_suppressed),
      .rain_suppressed(stat.rain_suppressed)
  );

  kl_slot_select u_slot_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .pixels_done(pixels_done),
      .entry_valid(entry_valid),
      .suppress   (suppress),
      .relabel    (relabel),
      .pixel_info (pixel_info),
      .no_prev    (!proc.prev_valid),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rd_echo    (rd_echo),
      .out_valid  (out_valid),
      .out_ready  (pix.ready),
      .out_rec    (out_rec),
      .frame_taken(frame_taken)
  );

  assign pix.valid = out_valid;
  assign pix.rec   = out_rec;

endmodule
