// Flat-port wrapper of kl_ingest for layout
module kl_ingest_flat
  import kl_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic           [    LANES-1:0]             tdc_valid,
    input  logic           [    LANES-1:0][  TS_W-1:0] tdc_time,
    input  logic           [    LANES-1:0]             tdc_parity,
    input  logic                                       shot_strobe,
    input  logic           [SHOT_ID_W-1:0]             shot_id,
    input  logic                                       ctrl_enable,
    input  kl_param_t                                  ctrl_shadow,
    output logic           [    LANES-1:0]             evt_valid,
    output logic           [    LANES-1:0][ BIN_W-1:0] evt_bin,
    output logic           [    LANES-1:0]             evt_bank,
    input  logic           [    LANES-1:0]             evt_ready,
    input  logic                                       evt_init_done,
    input  logic                                       frame_free_valid,
    input  logic                                       frame_free_bank,
    input  logic                                       frame_open_allowed,
    output logic                                       frame_open,
    output kl_param_t                                  frame_open_param,
    output logic                                       frame_open_first,
    output logic                                       frame_close,
    output logic           [   SPAN_W-1:0]             frame_close_span,
    output kl_shot_flags_t                             frame_close_flags,
    output logic           [    LANES-1:0][STAT_W-1:0] frame_close_drops,
    output logic           [    LANES-1:0]             frame_close_hot,
    output logic                                       frame_frame_open,
    output logic           [    BANKS-1:0]             frame_ingest_busy,
    output logic           [    LANES-1:0]             stat_drop_valid,
    output kl_drop_e       [    LANES-1:0]             stat_drop_reason,
    output logic                                       stat_hot_set,
    output logic           [SHOT_ID_W-1:0]             stat_missing_add,
    output logic                                       stat_dup_shot,
    output logic                                       stat_id_error
);

  kl_ctrl_if u_ctrl_if ();
  kl_evt_if u_evt_if ();
  kl_frame_if u_frame_if ();
  kl_stat_if u_stat_if ();

  // Inputs
  assign u_ctrl_if.enable        = ctrl_enable;
  assign u_ctrl_if.shadow        = ctrl_shadow;
  assign u_evt_if.ready          = evt_ready;
  assign u_evt_if.init_done      = evt_init_done;
  assign u_frame_if.free_valid   = frame_free_valid;
  assign u_frame_if.free_bank    = frame_free_bank;
  assign u_frame_if.open_allowed = frame_open_allowed;

  // Outputs
  assign evt_valid               = u_evt_if.valid;
  assign evt_bin                 = u_evt_if.bin;
  assign evt_bank                = u_evt_if.bank;
  assign frame_open              = u_frame_if.open;
  assign frame_open_param        = u_frame_if.open_param;
  assign frame_open_first        = u_frame_if.open_first;
  assign frame_close             = u_frame_if.close;
  assign frame_close_span        = u_frame_if.close_span;
  assign frame_close_flags       = u_frame_if.close_flags;
  assign frame_close_drops       = u_frame_if.close_drops;
  assign frame_close_hot         = u_frame_if.close_hot;
  assign frame_frame_open        = u_frame_if.frame_open;
  assign frame_ingest_busy       = u_frame_if.ingest_busy;
  assign stat_drop_valid         = u_stat_if.drop_valid;
  assign stat_drop_reason        = u_stat_if.drop_reason;
  assign stat_hot_set            = u_stat_if.hot_set;
  assign stat_missing_add        = u_stat_if.missing_add;
  assign stat_dup_shot           = u_stat_if.dup_shot;
  assign stat_id_error           = u_stat_if.id_error;

  kl_ingest u_ingest (
      .clk        (clk),
      .rst_n      (rst_n),
      .tdc_valid  (tdc_valid),
      .tdc_time   (tdc_time),
      .tdc_parity (tdc_parity),
      .shot_strobe(shot_strobe),
      .shot_id    (shot_id),
      .ctrl       (u_ctrl_if),
      .evt        (u_evt_if),
      .frame      (u_frame_if),
      .stat       (u_stat_if)
  );
endmodule
