// Flat-port wrapper of kl_frame_seq and its token queue for layout
module kl_frame_seq_flat
  import kl_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ctrl_enable,
    input  kl_param_t                                  ctrl_shadow,
    output logic                                       frame_free_valid,
    output logic                                       frame_free_bank,
    output logic                                       frame_open_allowed,
    input  logic                                       frame_open,
    input  kl_param_t                                  frame_open_param,
    input  logic                                       frame_open_first,
    input  logic                                       frame_close,
    input  logic           [   SPAN_W-1:0]             frame_close_span,
    input  kl_shot_flags_t                             frame_close_flags,
    input  logic           [    LANES-1:0][STAT_W-1:0] frame_close_drops,
    input  logic           [    LANES-1:0]             frame_close_hot,
    input  logic                                       frame_frame_open,
    input  logic           [    BANKS-1:0]             frame_ingest_busy,
    input  logic           [    LANES-1:0]             evt_valid,
    input  logic           [    LANES-1:0][ BIN_W-1:0] evt_bin,
    input  logic           [    LANES-1:0]             evt_bank,
    input  logic           [    LANES-1:0]             evt_ready,
    input  logic           [    BANKS-1:0]             evt_pipe_busy,
    input  logic                                       evt_init_done,
    output logic                                       proc_active,
    output logic                                       proc_start,
    output logic                                       proc_bank,
    output logic           [  FRAME_W-1:0]             proc_frame,
    output logic           [   SPAN_W-1:0]             proc_span,
    output logic                                       proc_prev_valid,
    output kl_param_t                                  proc_param,
    output logic                                       job0_valid,
    output logic           [   LANE_W-1:0]             job0_pixel,
    output logic                                       job0_bank,
    output logic                                       job0_last,
    input  logic                                       job0_ready,
    input  logic                                       job0_read_done,
    output logic                                       job1_valid,
    output logic           [   LANE_W-1:0]             job1_pixel,
    output logic                                       job1_bank,
    output logic                                       job1_last,
    input  logic                                       job1_ready,
    input  logic                                       job1_read_done,
    output logic                                       token_head_valid,
    output kl_token_t                                  token_head,
    output logic           [    LANES-1:0][STAT_W-1:0] token_head_drops,
    output logic           [    LANES-1:0]             token_head_hot,
    output kl_shot_flags_t                             token_head_flags,
    output logic           [    LANES-1:0][STAT_W-1:0] token_run_drops,
    output logic           [    LANES-1:0]             token_run_hot,
    output logic           [TOKEN_DEPTH:0]             token_count,
    input  logic                                       token_pop,
    input  logic                                       token_run_take,
    output logic                                       stat_frame_opened,
    output logic                                       stat_frame_dropped
);

  kl_ctrl_if u_ctrl_if ();
  kl_frame_if u_frame_if ();
  kl_evt_if u_evt_if ();
  kl_proc_if u_proc_if ();
  kl_job_if u_job0_if ();
  kl_job_if u_job1_if ();
  kl_token_if u_token_if ();
  kl_stat_if u_stat_if ();

  // Inputs
  assign u_ctrl_if.enable       = ctrl_enable;
  assign u_ctrl_if.shadow       = ctrl_shadow;
  assign u_frame_if.open        = frame_open;
  assign u_frame_if.open_param  = frame_open_param;
  assign u_frame_if.open_first  = frame_open_first;
  assign u_frame_if.close       = frame_close;
  assign u_frame_if.close_span  = frame_close_span;
  assign u_frame_if.close_flags = frame_close_flags;
  assign u_frame_if.close_drops = frame_close_drops;
  assign u_frame_if.close_hot   = frame_close_hot;
  assign u_frame_if.frame_open  = frame_frame_open;
  assign u_frame_if.ingest_busy = frame_ingest_busy;
  assign u_evt_if.valid         = evt_valid;
  assign u_evt_if.bin           = evt_bin;
  assign u_evt_if.bank          = evt_bank;
  assign u_evt_if.ready         = evt_ready;
  assign u_evt_if.pipe_busy     = evt_pipe_busy;
  assign u_evt_if.init_done     = evt_init_done;
  assign u_job0_if.ready        = job0_ready;
  assign u_job0_if.read_done    = job0_read_done;
  assign u_job1_if.ready        = job1_ready;
  assign u_job1_if.read_done    = job1_read_done;
  assign u_token_if.pop         = token_pop;
  assign u_token_if.run_take    = token_run_take;

  // Outputs
  assign frame_free_valid       = u_frame_if.free_valid;
  assign frame_free_bank        = u_frame_if.free_bank;
  assign frame_open_allowed     = u_frame_if.open_allowed;
  assign proc_active            = u_proc_if.active;
  assign proc_start             = u_proc_if.start;
  assign proc_bank              = u_proc_if.bank;
  assign proc_frame             = u_proc_if.frame;
  assign proc_span              = u_proc_if.span;
  assign proc_prev_valid        = u_proc_if.prev_valid;
  assign proc_param             = u_proc_if.param;
  assign job0_valid             = u_job0_if.valid;
  assign job0_pixel             = u_job0_if.pixel;
  assign job0_bank              = u_job0_if.bank;
  assign job0_last              = u_job0_if.last;
  assign job1_valid             = u_job1_if.valid;
  assign job1_pixel             = u_job1_if.pixel;
  assign job1_bank              = u_job1_if.bank;
  assign job1_last              = u_job1_if.last;
  assign token_head_valid       = u_token_if.head_valid;
  assign token_head             = u_token_if.head;
  assign token_head_drops       = u_token_if.head_drops;
  assign token_head_hot         = u_token_if.head_hot;
  assign token_head_flags       = u_token_if.head_flags;
  assign token_run_drops        = u_token_if.run_drops;
  assign token_run_hot          = u_token_if.run_hot;
  assign token_count            = u_token_if.count;
  assign stat_frame_opened      = u_stat_if.frame_opened;
  assign stat_frame_dropped     = u_stat_if.frame_dropped;

  kl_frame_seq u_frame_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .ctrl (u_ctrl_if),
      .frame(u_frame_if),
      .evt  (u_evt_if),
      .proc (u_proc_if),
      .job0 (u_job0_if),
      .job1 (u_job1_if),
      .token(u_token_if),
      .stat (u_stat_if)
  );
endmodule
