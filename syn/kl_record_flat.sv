// Flat-port wrapper of kl_record, its output FIFO and snapshot packer for layout
module kl_record_flat
  import kl_pkg::*;
#(
    parameter int SNAPSHOT_EN = 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         token_head_valid,
    input  kl_token_t                                    token_head,
    input  logic           [      LANES-1:0][STAT_W-1:0] token_head_drops,
    input  logic           [      LANES-1:0]             token_head_hot,
    input  kl_shot_flags_t                               token_head_flags,
    input  logic           [      LANES-1:0][STAT_W-1:0] token_run_drops,
    input  logic           [      LANES-1:0]             token_run_hot,
    input  logic           [  TOKEN_DEPTH:0]             token_count,
    output logic                                         token_pop,
    output logic                                         token_run_take,
    input  logic                                         pix_valid,
    input  kl_pixel_rec_t                                pix_rec,
    output logic                                         pix_ready,
    input  logic                                         proc_active,
    input  logic                                         proc_start,
    input  logic                                         proc_bank,
    input  logic           [    FRAME_W-1:0]             proc_frame,
    input  logic           [     SPAN_W-1:0]             proc_span,
    input  logic                                         proc_prev_valid,
    input  kl_param_t                                    proc_param,
    input  logic                                         snap0_valid,
    input  logic           [     LANE_W-1:0]             snap0_pixel,
    input  logic           [WORD_ADDR_W-1:0]             snap0_word,
    input  logic           [     WORD_W-1:0]             snap0_data,
    input  logic                                         snap1_valid,
    input  logic           [     LANE_W-1:0]             snap1_pixel,
    input  logic           [WORD_ADDR_W-1:0]             snap1_word,
    input  logic           [     WORD_W-1:0]             snap1_data,
    output logic                                         stat_frame_done,
    output logic           [    FRAME_W-1:0]             stat_frame_done_number,
    output logic                                         stat_snap_done,
    output logic                                         rec_tvalid,
    input  logic                                         rec_tready,
    output logic           [     BEAT_W-1:0]             rec_tdata,
    output logic                                         rec_tlast,
    output logic                                         snap_tvalid,
    input  logic                                         snap_tready,
    output logic           [     BEAT_W-1:0]             snap_tdata,
    output logic                                         snap_tlast
);

  kl_token_if u_token_if ();
  kl_pixrec_if u_pix_if ();
  kl_proc_if u_proc_if ();
  kl_snap_if u_snap0_if ();
  kl_snap_if u_snap1_if ();
  kl_stat_if u_stat_if ();

  // Inputs
  assign u_token_if.head_valid  = token_head_valid;
  assign u_token_if.head        = token_head;
  assign u_token_if.head_drops  = token_head_drops;
  assign u_token_if.head_hot    = token_head_hot;
  assign u_token_if.head_flags  = token_head_flags;
  assign u_token_if.run_drops   = token_run_drops;
  assign u_token_if.run_hot     = token_run_hot;
  assign u_token_if.count       = token_count;
  assign u_pix_if.valid         = pix_valid;
  assign u_pix_if.rec           = pix_rec;
  assign u_proc_if.active       = proc_active;
  assign u_proc_if.start        = proc_start;
  assign u_proc_if.bank         = proc_bank;
  assign u_proc_if.frame        = proc_frame;
  assign u_proc_if.span         = proc_span;
  assign u_proc_if.prev_valid   = proc_prev_valid;
  assign u_proc_if.param        = proc_param;
  assign u_snap0_if.valid       = snap0_valid;
  assign u_snap0_if.pixel       = snap0_pixel;
  assign u_snap0_if.word        = snap0_word;
  assign u_snap0_if.data        = snap0_data;
  assign u_snap1_if.valid       = snap1_valid;
  assign u_snap1_if.pixel       = snap1_pixel;
  assign u_snap1_if.word        = snap1_word;
  assign u_snap1_if.data        = snap1_data;

  // Outputs
  assign token_pop              = u_token_if.pop;
  assign token_run_take         = u_token_if.run_take;
  assign pix_ready              = u_pix_if.ready;
  assign stat_frame_done        = u_stat_if.frame_done;
  assign stat_frame_done_number = u_stat_if.frame_done_number;
  assign stat_snap_done         = u_stat_if.snap_done;

  kl_record #(
      .SNAPSHOT_EN(SNAPSHOT_EN)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .token      (u_token_if),
      .pix        (u_pix_if),
      .proc       (u_proc_if),
      .snap0      (u_snap0_if),
      .snap1      (u_snap1_if),
      .stat       (u_stat_if),
      .rec_tvalid (rec_tvalid),
      .rec_tready (rec_tready),
      .rec_tdata  (rec_tdata),
      .rec_tlast  (rec_tlast),
      .snap_tvalid(snap_tvalid),
      .snap_tready(snap_tready),
      .snap_tdata (snap_tdata),
      .snap_tlast (snap_tlast)
  );
endmodule
