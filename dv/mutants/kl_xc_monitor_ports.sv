// kl_xc_monitor at its shipped size with every interface signal on a port, for equivalence proofs
module kl_xc_monitor_ports
  import kl_xc_pkg::*;
#(
    parameter int LANES = XC_LANES
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [           SPAN_W-1:0]   span_q,
    input  logic                           mon_en_q,
    input  logic [     MON_WINDOW_W-1:0]   mon_window,
    input  logic [      MON_RATIO_W-1:0]   mon_ratio,
    input  logic [        MON_MIN_W-1:0]   mon_min,
    input  logic                           strobe_s2,
    input  logic [            LANES-1:0]   good,
    input  logic [LANES-1:0][XC_TS_W-1:0]  raw_time,
    input  logic [LANES-1:0][XC_TS_W-1:0]  dehop_time,
    output logic                           window_done,
    output logic                           flag_now,
    output logic [        MON_CNT_W-1:0]   raw_peak,
    output logic [        MON_BIN_W-1:0]   raw_bin,
    output logic [        MON_CNT_W-1:0]   dehop_peak,
    output logic [        MON_BIN_W-1:0]   dehop_bin,
    output logic [      MON_TOTAL_W-1:0]   raw_total,
    output logic [      MON_TOTAL_W-1:0]   dehop_total,
    output logic [        MON_CNT_W-1:0]   raw_excess,
    output logic [        MON_CNT_W-1:0]   dehop_excess,
    output logic                           flag,
    output logic                           window_open
);

  kl_xc_cfg_if u_cfg_if ();
  kl_xc_shot_if u_shot_if ();
  kl_xc_sample_if #(.LANES(LANES)) u_sample_if ();
  kl_xc_mon_if u_mon_if ();

  // Inputs
  assign u_cfg_if.span_q        = span_q;
  assign u_cfg_if.mon_en_q      = mon_en_q;
  assign u_cfg_if.mon_window    = mon_window;
  assign u_cfg_if.mon_ratio     = mon_ratio;
  assign u_cfg_if.mon_min       = mon_min;
  assign u_shot_if.strobe_s2    = strobe_s2;
  assign u_sample_if.good       = good;
  assign u_sample_if.raw_time   = raw_time;
  assign u_sample_if.dehop_time = dehop_time;

  kl_xc_monitor #(
      .LANES(LANES)
  ) u_monitor (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (u_cfg_if),
      .shot  (u_shot_if),
      .sample(u_sample_if),
      .result(u_mon_if)
  );

  // Outputs
  assign window_done  = u_mon_if.window_done;
  assign flag_now     = u_mon_if.flag_now;
  assign raw_peak     = u_mon_if.raw_peak;
  assign raw_bin      = u_mon_if.raw_bin;
  assign dehop_peak   = u_mon_if.dehop_peak;
  assign dehop_bin    = u_mon_if.dehop_bin;
  assign raw_total    = u_mon_if.raw_total;
  assign dehop_total  = u_mon_if.dehop_total;
  assign raw_excess   = u_mon_if.raw_excess;
  assign dehop_excess = u_mon_if.dehop_excess;
  assign flag         = u_mon_if.flag;
  assign window_open  = u_mon_if.window_open;

endmodule
