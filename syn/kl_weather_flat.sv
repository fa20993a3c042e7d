// Flat-port wrapper of kl_weather for layout
module kl_weather_flat
  import kl_pkg::*;
#(
    parameter int WEATHER_EN = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            proc_active,
    input  logic                            proc_start,
    input  logic                            proc_bank,
    input  logic           [   FRAME_W-1:0] proc_frame,
    input  logic           [    SPAN_W-1:0] proc_span,
    input  logic                            proc_prev_valid,
    input  kl_param_t                       proc_param,
    input  logic                            cand0_valid,
    input  logic           [    LANE_W-1:0] cand0_pixel,
    input  logic           [CAND_IDX_W-1:0] cand0_rank,
    input  kl_cand_t                        cand0,
    input  logic                            cand0_done_valid,
    input  logic           [    LANE_W-1:0] cand0_done_pixel,
    input  kl_pixel_info_t                  cand0_done_info,
    input  logic                            cand1_valid,
    input  logic           [    LANE_W-1:0] cand1_pixel,
    input  logic           [CAND_IDX_W-1:0] cand1_rank,
    input  kl_cand_t                        cand1,
    input  logic                            cand1_done_valid,
    input  logic           [    LANE_W-1:0] cand1_done_pixel,
    input  kl_pixel_info_t                  cand1_done_info,
    output logic                            pix_valid,
    output kl_pixel_rec_t                   pix_rec,
    input  logic                            pix_ready,
    output logic                            stat_fog_suppressed,
    output logic                            stat_rain_suppressed
);

  kl_proc_if u_proc_if ();
  kl_cand_if u_cand0_if ();
  kl_cand_if u_cand1_if ();
  kl_pixrec_if u_pix_if ();
  kl_stat_if u_stat_if ();

  // Inputs
  assign u_proc_if.active      = proc_active;
  assign u_proc_if.start       = proc_start;
  assign u_proc_if.bank        = proc_bank;
  assign u_proc_if.frame       = proc_frame;
  assign u_proc_if.span        = proc_span;
  assign u_proc_if.prev_valid  = proc_prev_valid;
  assign u_proc_if.param       = proc_param;
  assign u_cand0_if.cand_valid = cand0_valid;
  assign u_cand0_if.cand_pixel = cand0_pixel;
  assign u_cand0_if.cand_rank  = cand0_rank;
  assign u_cand0_if.cand       = cand0;
  assign u_cand0_if.done_valid = cand0_done_valid;
  assign u_cand0_if.done_pixel = cand0_done_pixel;
  assign u_cand0_if.done_info  = cand0_done_info;
  assign u_cand1_if.cand_valid = cand1_valid;
  assign u_cand1_if.cand_pixel = cand1_pixel;
  assign u_cand1_if.cand_rank  = cand1_rank;
  assign u_cand1_if.cand       = cand1;
  assign u_cand1_if.done_valid = cand1_done_valid;
  assign u_cand1_if.done_pixel = cand1_done_pixel;
  assign u_cand1_if.done_info  = cand1_done_info;
  assign u_pix_if.ready        = pix_ready;

  // Outputs
  assign pix_valid             = u_pix_if.valid;
  assign pix_rec               = u_pix_if.rec;
  assign stat_fog_suppressed   = u_stat_if.fog_suppressed;
  assign stat_rain_suppressed  = u_stat_if.rain_suppressed;

  kl_weather #(
      .WEATHER_EN(WEATHER_EN)
  ) u_weather (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (u_proc_if),
      .cand0(u_cand0_if),
      .cand1(u_cand1_if),
      .pix  (u_pix_if),
      .stat (u_stat_if)
  );
endmodule
