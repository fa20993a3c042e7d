// Flat-port wrapper of kl_regs for layout
module kl_regs_flat
  import kl_pkg::*;
#(
    parameter int PILEUP_EN   = 1,
    parameter int WEATHER_EN  = 1,
    parameter int SNAPSHOT_EN = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic      [         11:0] paddr,
    input  logic      [         31:0] pwdata,
    input  logic      [          3:0] pstrb,
    input  logic      [          2:0] pprot,
    output logic      [         31:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    output logic                      ctrl_enable,
    output kl_param_t                 ctrl_shadow,
    input  logic                      ctrl_init_done,
    input  logic                      ctrl_frame_open,
    input  logic                      ctrl_processing,
    input  logic      [TOKEN_DEPTH:0] ctrl_tokens,
    input  logic      [    LANES-1:0] stat_drop_valid,
    input  kl_drop_e  [    LANES-1:0] stat_drop_reason,
    input  logic                      stat_hot_set,
    input  logic      [SHOT_ID_W-1:0] stat_missing_add,
    input  logic                      stat_dup_shot,
    input  logic                      stat_id_error,
    input  logic                      stat_frame_opened,
    input  logic                      stat_frame_dropped,
    input  logic                      stat_bin_saturated,
    input  logic                      stat_fog_suppressed,
    input  logic                      stat_rain_suppressed,
    input  logic                      stat_frame_done,
    input  logic      [  FRAME_W-1:0] stat_frame_done_number,
    input  logic                      stat_snap_done,
    output logic                      irq
);

  kl_ctrl_if u_ctrl_if ();
  kl_stat_if u_stat_if ();

  // Inputs
  assign u_ctrl_if.init_done         = ctrl_init_done;
  assign u_ctrl_if.frame_open        = ctrl_frame_open;
  assign u_ctrl_if.processing        = ctrl_processing;
  assign u_ctrl_if.tokens            = ctrl_tokens;
  assign u_stat_if.drop_valid        = stat_drop_valid;
  assign u_stat_if.drop_reason       = stat_drop_reason;
  assign u_stat_if.hot_set           = stat_hot_set;
  assign u_stat_if.missing_add       = stat_missing_add;
  assign u_stat_if.dup_shot          = stat_dup_shot;
  assign u_stat_if.id_error          = stat_id_error;
  assign u_stat_if.frame_opened      = stat_frame_opened;
  assign u_stat_if.frame_dropped     = stat_frame_dropped;
  assign u_stat_if.bin_saturated     = stat_bin_saturated;
  assign u_stat_if.fog_suppressed    = stat_fog_suppressed;
  assign u_stat_if.rain_suppressed   = stat_rain_suppressed;
  assign u_stat_if.frame_done        = stat_frame_done;
  assign u_stat_if.frame_done_number = stat_frame_done_number;
  assign u_stat_if.snap_done         = stat_snap_done;

  // Outputs
  assign ctrl_enable                 = u_ctrl_if.enable;
  assign ctrl_shadow                 = u_ctrl_if.shadow;

  kl_regs #(
      .PILEUP_EN  (PILEUP_EN),
      .WEATHER_EN (WEATHER_EN),
      .SNAPSHOT_EN(SNAPSHOT_EN)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .ctrl   (u_ctrl_if),
      .stat   (u_stat_if),
      .irq    (irq)
  );
endmodule
