// Flat-port wrapper of kl_hist for layout, with the lane count as a parameter
module kl_hist_flat
  import kl_pkg::*;
#(
    parameter int HIST_LANES  = LANES,
    parameter int HIST_LANE_W = $clog2(HIST_LANES)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [ HIST_LANES-1:0]            evt_valid,
    input  logic [ HIST_LANES-1:0][BIN_W-1:0] evt_bin,
    input  logic [ HIST_LANES-1:0]            evt_bank,
    output logic [ HIST_LANES-1:0]            evt_ready,
    output logic [      BANKS-1:0]            evt_pipe_busy,
    output logic                              evt_init_done,
    input  logic                              bank0_req_valid,
    input  logic [HIST_LANE_W-1:0]            bank0_req_lane,
    input  logic                              bank0_req_bank,
    input  logic [WORD_ADDR_W-1:0]            bank0_req_word,
    output logic                              bank0_rsp_valid,
    output logic [     WORD_W-1:0]            bank0_rsp_data,
    input  logic                              bank1_req_valid,
    input  logic [HIST_LANE_W-1:0]            bank1_req_lane,
    input  logic                              bank1_req_bank,
    input  logic [WORD_ADDR_W-1:0]            bank1_req_word,
    output logic                              bank1_rsp_valid,
    output logic [     WORD_W-1:0]            bank1_rsp_data,
    output logic                              bin_saturated
);

  kl_evt_if u_evt_if ();
  kl_bank_if u_bank0_if ();
  kl_bank_if u_bank1_if ();

  // Lanes past HIST_LANES are tied off
  always_comb begin
    u_evt_if.valid = '0;
    u_evt_if.bin = '0;
    u_evt_if.bank = '0;
    u_evt_if.valid[HIST_LANES-1:0] = evt_valid;
    u_evt_if.bin[HIST_LANES-1:0] = evt_bin;
    u_evt_if.bank[HIST_LANES-1:0] = evt_bank;
  end

  assign evt_ready            = u_evt_if.ready[HIST_LANES-1:0];
  assign evt_pipe_busy        = u_evt_if.pipe_busy;
  assign evt_init_done        = u_evt_if.init_done;

  // Engine ports, with lane numbers confined to the lanes present
  assign u_bank0_if.req_valid = bank0_req_valid;
  assign u_bank0_if.req_lane  = LANE_W'(bank0_req_lane);
  assign u_bank0_if.req_bank  = bank0_req_bank;
  assign u_bank0_if.req_word  = bank0_req_word;
  assign bank0_rsp_valid      = u_bank0_if.rsp_valid;
  assign bank0_rsp_data       = u_bank0_if.rsp_data;
  assign u_bank1_if.req_valid = bank1_req_valid;
  assign u_bank1_if.req_lane  = LANE_W'(bank1_req_lane);
  assign u_bank1_if.req_bank  = bank1_req_bank;
  assign u_bank1_if.req_word  = bank1_req_word;
  assign bank1_rsp_valid      = u_bank1_if.rsp_valid;
  assign bank1_rsp_data       = u_bank1_if.rsp_data;

  kl_hist #(
      .LANES(HIST_LANES),
      .BINS (BINS)
  ) u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .evt          (u_evt_if),
      .bank0        (u_bank0_if),
      .bank1        (u_bank1_if),
      .bin_saturated(bin_saturated)
  );
endmodule
