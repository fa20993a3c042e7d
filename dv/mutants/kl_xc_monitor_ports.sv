// kl_xc_monitor at its shipped size with every interface signal on a port, for equivalence proofs
module kl_xc_monitor_ports
  import kl_xc_pkg::*;
#(
    parameter int LANES = XC_LANES,
    parameter int BINS  = MON_BINS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [      SPAN_W-1:0]              span_q,
    input  logic                                 mon_en_q,
    input  logic [MON_WINDOW_W-1:0]              mon_window,
    input  logic [     MON_K_W-1:0]              mon_k,
    input  logic [   MON_MIN_W-1:0]              mon_min,
    input  logic                                 strobe_s2,
    input  logic                                 set_s2,
    input  logic [       LANES-1:0]              valid,
    input  logic [       LANES-1:0][XC_TS_W-1:0] raw_time,
    output logic                                 window_done,
    output logic                                 flag_now,
    output logic                                 undecided_now,
    output logic [   MON_CNT_W-1:0]              peak,
    output logic [   MON_BIN_W-1:0]              peak_bin,
    output logic [   MON_CNT_W-1:0]              mean,
    output logic [   MON_CNT_W-1:0]              excess,
    output logic [ MON_TOTAL_W-1:0]              total_a,
    output logic [ MON_TOTAL_W-1:0]              total_b,
    output logic [MON_WINDOW_W-1:0]              shots_a,
    output logic [MON_WINDOW_W-1:0]              shots_b,
    output logic                                 flag,
    output logic                                 undecided,
    output logic                                 window_open
);

  kl_xc_cfg_if u_cfg_if ();
  kl_xc_shot_if u_shot_if ();
  kl_xc_sample_if #(.LANES(LANES)) u_sample_if ();
  kl_xc_mon_if u_mon_if ();

  // Inputs
  assign u_cfg_if.span_q      = span_q;
  assign u_cfg_if.mon_en_q    = mon_en_q;
  assign u_cfg_if.mon_window  = mon_window;
  assign u_cfg_if.mon_k       = mon_k;
  assign u_cfg_if.mon_min     = mon_min;
  assign u_shot_if.strobe_s2  = strobe_s2;
  assign u_shot_if.set_s2     = set_s2;
  assign u_sample_if.valid    = valid;
  assign u_sample_if.raw_time = raw_time;

  kl_xc_monitor #(
      .LANES(LANES),
      .BINS (BINS)
  ) u_monitor (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (u_cfg_if),
      .shot  (u_shot_if),
      .sample(u_sample_if),
      .result(u_mon_if)
  );

  // Outputs
  assign window_done   = u_mon_if.window_done;
  assign flag_now      = u_mon_if.flag_now;
  assign undecided_now = u_mon_if.undecided_now;
  assign peak          = u_mon_if.peak;
  assign peak_bin      = u_mon_if.peak_bin;
  assign mean          = u_mon_if.mean;
  assign excess        = u_mon_if.excess;
  assign total_a       = u_mon_if.total_a;
  assign total_b       = u_mon_if.total_b;
  assign shots_a       = u_mon_if.shots_a;
  assign shots_b       = u_mon_if.shots_b;
  assign flag          = u_mon_if.flag;
  assign undecided     = u_mon_if.undecided;
  assign window_open   = u_mon_if.window_open;

endmodule
