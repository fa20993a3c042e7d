// Flat-port wrapper of the correlator monitor's bin counters for layout
module kl_mon_hist_flat
  import kl_xc_pkg::*;
#(
    parameter int LANES = XC_LANES,
    parameter int BINS  = MON_BINS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [       LANES-1:0]                hit_i,
    input  logic [       LANES-1:0][MON_BIN_W-1:0] bin_i,
    input  logic                                   set_i,
    input  logic                                   start_i,
    input  logic                                   strobe_i,
    input  logic                                   end_i,
    output logic                                   end_o,
    output logic [        BINS-1:0][MON_CNT_W-1:0] count_a_o,
    output logic [        BINS-1:0][MON_CNT_W-1:0] count_b_o,
    output logic [ MON_TOTAL_W-1:0]                total_a_o,
    output logic [ MON_TOTAL_W-1:0]                total_b_o,
    output logic [MON_WINDOW_W-1:0]                shots_a_o,
    output logic [MON_WINDOW_W-1:0]                shots_b_o
);

  kl_xc_mon_hist #(
      .LANES(LANES),
      .BINS (BINS)
  ) u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .hit_i    (hit_i),
      .bin_i    (bin_i),
      .set_i    (set_i),
      .start_i  (start_i),
      .strobe_i (strobe_i),
      .end_i    (end_i),
      .end_o    (end_o),
      .count_a_o(count_a_o),
      .count_b_o(count_b_o),
      .total_a_o(total_a_o),
      .total_b_o(total_b_o),
      .shots_a_o(shots_a_o),
      .shots_b_o(shots_b_o)
  );

endmodule
