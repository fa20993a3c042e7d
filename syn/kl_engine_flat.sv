// Flat-port wrapper of one pixel engine for layout
module kl_engine_flat
  import kl_pkg::*;
#(
    parameter int PILEUP_EN = 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             proc_active,
    input  logic                             proc_start,
    input  logic                             proc_bank,
    input  logic           [    FRAME_W-1:0] proc_frame,
    input  logic           [     SPAN_W-1:0] proc_span,
    input  logic                             proc_prev_valid,
    input  kl_param_t                        proc_param,
    input  logic                             job_valid,
    input  logic           [     LANE_W-1:0] job_pixel,
    input  logic                             job_bank,
    input  logic                             job_last,
    output logic                             job_ready,
    output logic                             job_read_done,
    output logic                             bank_req_valid,
    output logic           [     LANE_W-1:0] bank_req_lane,
    output logic                             bank_req_bank,
    output logic           [WORD_ADDR_W-1:0] bank_req_word,
    input  logic                             bank_rsp_valid,
    input  logic           [     WORD_W-1:0] bank_rsp_data,
    output logic                             cand_valid,
    output logic           [     LANE_W-1:0] cand_pixel,
    output logic           [ CAND_IDX_W-1:0] cand_rank,
    output kl_cand_t                         cand,
    output logic                             cand_done_valid,
    output logic           [     LANE_W-1:0] cand_done_pixel,
    output kl_pixel_info_t                   cand_done_info,
    output logic                             snap_valid,
    output logic           [     LANE_W-1:0] snap_pixel,
    output logic           [WORD_ADDR_W-1:0] snap_word,
    output logic           [     WORD_W-1:0] snap_data
);

  kl_proc_if u_proc_if ();
  kl_job_if u_job_if ();
  kl_bank_if u_bank_if ();
  kl_cand_if u_cand_if ();
  kl_snap_if u_snap_if ();

  // Inputs
  assign u_proc_if.active     = proc_active;
  assign u_proc_if.start      = proc_start;
  assign u_proc_if.bank       = proc_bank;
  assign u_proc_if.frame      = proc_frame;
  assign u_proc_if.span       = proc_span;
  assign u_proc_if.prev_valid = proc_prev_valid;
  assign u_proc_if.param      = proc_param;
  assign u_job_if.valid       = job_valid;
  assign u_job_if.pixel       = job_pixel;
  assign u_job_if.bank        = job_bank;
  assign u_job_if.last        = job_last;
  assign u_bank_if.rsp_valid  = bank_rsp_valid;
  assign u_bank_if.rsp_data   = bank_rsp_data;

  // Outputs
  assign job_ready            = u_job_if.ready;
  assign job_read_done        = u_job_if.read_done;
  assign bank_req_valid       = u_bank_if.req_valid;
  assign bank_req_lane        = u_bank_if.req_lane;
  assign bank_req_bank        = u_bank_if.req_bank;
  assign bank_req_word        = u_bank_if.req_word;
  assign cand_valid           = u_cand_if.cand_valid;
  assign cand_pixel           = u_cand_if.cand_pixel;
  assign cand_rank            = u_cand_if.cand_rank;
  assign cand                 = u_cand_if.cand;
  assign cand_done_valid      = u_cand_if.done_valid;
  assign cand_done_pixel      = u_cand_if.done_pixel;
  assign cand_done_info       = u_cand_if.done_info;
  assign snap_valid           = u_snap_if.valid;
  assign snap_pixel           = u_snap_if.pixel;
  assign snap_word            = u_snap_if.word;
  assign snap_data            = u_snap_if.data;

  kl_engine #(
      .ENGINE   (0),
      .PILEUP_EN(PILEUP_EN)
  ) u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (u_proc_if),
      .job  (u_job_if),
      .bank (u_bank_if),
      .cand (u_cand_if),
      .snap (u_snap_if)
  );
endmodule
