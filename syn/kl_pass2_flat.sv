// Flat-port wrapper of pass 2 of a pixel engine, for layout
module kl_pass2_flat
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            proc_active,
    input  logic                            proc_start,
    input  logic                            proc_bank,
    input  logic           [   FRAME_W-1:0] proc_frame,
    input  logic           [    SPAN_W-1:0] proc_span,
    input  logic                            proc_prev_valid,
    input  kl_param_t                       proc_param,
    input  logic                            pass_valid,
    output logic                            pass_ready,
    input  logic           [    LANE_W-1:0] pass_pixel,
    input  logic                            pass_buffer,
    input  logic                            pass_last,
    input  logic           [   FLOOR_W-1:0] pass_floor_level,
    input  logic           [    SQRT_W-1:0] pass_noise,
    input  logic           [       Y_W-1:0] pass_threshold,
    input  kl_pixel_info_t                  pass_info,
    output logic                            pass_rd_en,
    output logic                            pass_rd_buffer,
    output logic           [     BIN_W-1:0] pass_rd_addr,
    input  logic           [       C_W-1:0] pass_rd_data,
    input  logic           [    GAIN_W-1:0] pass_rd_gain,
    output logic                            pass_release_valid,
    output logic                            pass_release_buffer,
    output logic                            cand_valid,
    output logic           [    LANE_W-1:0] cand_pixel,
    output logic           [CAND_IDX_W-1:0] cand_rank,
    output kl_cand_t                        cand,
    output logic                            cand_done_valid,
    output logic           [    LANE_W-1:0] cand_done_pixel,
    output kl_pixel_info_t                  cand_done_info
);

  kl_proc_if u_proc_if ();
  kl_pass_if u_pass_if ();
  kl_cand_if u_cand_if ();

  // Inputs
  assign u_proc_if.active      = proc_active;
  assign u_proc_if.start       = proc_start;
  assign u_proc_if.bank        = proc_bank;
  assign u_proc_if.frame       = proc_frame;
  assign u_proc_if.span        = proc_span;
  assign u_proc_if.prev_valid  = proc_prev_valid;
  assign u_proc_if.param       = proc_param;
  assign u_pass_if.valid       = pass_valid;
  assign u_pass_if.pixel       = pass_pixel;
  assign u_pass_if.buffer      = pass_buffer;
  assign u_pass_if.last        = pass_last;
  assign u_pass_if.floor_level = pass_floor_level;
  assign u_pass_if.noise       = pass_noise;
  assign u_pass_if.threshold   = pass_threshold;
  assign u_pass_if.info        = pass_info;
  assign u_pass_if.rd_data     = pass_rd_data;
  assign u_pass_if.rd_gain     = pass_rd_gain;

  // Outputs
  assign pass_ready            = u_pass_if.ready;
  assign pass_rd_en            = u_pass_if.rd_en;
  assign pass_rd_buffer        = u_pass_if.rd_buffer;
  assign pass_rd_addr          = u_pass_if.rd_addr;
  assign pass_release_valid    = u_pass_if.release_valid;
  assign pass_release_buffer   = u_pass_if.release_buffer;
  assign cand_valid            = u_cand_if.cand_valid;
  assign cand_pixel            = u_cand_if.cand_pixel;
  assign cand_rank             = u_cand_if.cand_rank;
  assign cand                  = u_cand_if.cand;
  assign cand_done_valid       = u_cand_if.done_valid;
  assign cand_done_pixel       = u_cand_if.done_pixel;
  assign cand_done_info        = u_cand_if.done_info;

  kl_pass2 u_pass2 (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (u_proc_if),
      .pass (u_pass_if),
      .cand (u_cand_if)
  );
endmodule
