// Flat-port wrapper of the correlator monitor's search over the per-bin minima for layout
module kl_mon_search_flat
  import kl_xc_pkg::*;
#(
    parameter int BINS = MON_BINS,
    // Width of the window record that kl_xc_monitor passes through the search
    parameter int PAYLOAD_W = 2 * MON_TOTAL_W + 2 * MON_WINDOW_W + 1 + 2 * MON_K_W + MON_MIN_W
        + MON_RECIP_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                capture_i,
    input  logic [  MON_BIN_W:0]                bins_used_i,
    input  logic [     BINS-1:0][MON_CNT_W-1:0] count_a_i,
    input  logic [     BINS-1:0][MON_CNT_W-1:0] count_b_i,
    input  logic [PAYLOAD_W-1:0]                payload_i,
    output logic                                done_o,
    output logic [MON_CNT_W-1:0]                peak_o,
    output logic [MON_BIN_W-1:0]                bin_o,
    output logic [MON_SUM_W-1:0]                sum_o,
    output logic [PAYLOAD_W-1:0]                payload_o
);

  kl_xc_mon_search #(
      .BINS     (BINS),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_search (
      .clk        (clk),
      .rst_n      (rst_n),
      .capture_i  (capture_i),
      .bins_used_i(bins_used_i),
      .count_a_i  (count_a_i),
      .count_b_i  (count_b_i),
      .payload_i  (payload_i),
      .done_o     (done_o),
      .peak_o     (peak_o),
      .bin_o      (bin_o),
      .sum_o      (sum_o),
      .payload_o  (payload_o)
  );

endmodule
