// Kecskemet-LRP top level: flat ports around the eight units.
// Ingest and accumulation take every event on the 16 lanes, while the two pixel engines, the
// classifier and the formatter work on the other bank. The units talk through the interfaces
// declared here, so this file only wires them.
module kl_top
  import kl_pkg::*;
#(
    parameter int PILEUP_EN   = 1,
    parameter int WEATHER_EN  = 1,
    parameter int SNAPSHOT_EN = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [      LANES-1:0] tdc_valid_i,
    input  logic [ LANES*TS_W-1:0] tdc_time_i,
    input  logic [      LANES-1:0] tdc_parity_i,
    input  logic                   shot_strobe_i,
    input  logic [  SHOT_ID_W-1:0] shot_id_i,
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [           11:0] paddr_i,
    input  logic [           31:0] pwdata_i,
    input  logic [            3:0] pstrb_i,
    input  logic [            2:0] pprot_i,
    output logic [           31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    output logic                   rec_tvalid_o,
    input  logic                   rec_tready_i,
    output logic [     BEAT_W-1:0] rec_tdata_o,
    output logic                   rec_tlast_o,
    output logic                   snap_tvalid_o,
    input  logic                   snap_tready_i,
    output logic [     BEAT_W-1:0] snap_tdata_o,
    output logic                   snap_tlast_o,
    output logic                   irq_o
);

  // Unit interfaces
  kl_evt_if u_evt_if ();
  kl_frame_if u_frame_if ();
  kl_bank_if u_bank0_if ();
  kl_bank_if u_bank1_if ();
  kl_snap_if u_snap0_if ();
  kl_snap_if u_snap1_if ();
  kl_proc_if u_proc_if ();
  kl_job_if u_job0_if ();
  kl_job_if u_job1_if ();
  kl_cand_if u_cand0_if ();
  kl_cand_if u_cand1_if ();
  kl_pixrec_if u_pixrec_if ();
  kl_token_if u_token_if ();
  kl_stat_if u_stat_if ();
  kl_ctrl_if u_ctrl_if ();

  // Lane bundles
  logic [LANES-1:0][TS_W-1:0] tdc_time;
  logic                       bin_saturated;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tdc_time[lane] = tdc_time_i[lane*TS_W+:TS_W];
    end
  end

  // Status gathered for the register file
  assign u_ctrl_if.init_done  = u_evt_if.init_done;
  assign u_ctrl_if.frame_open = u_frame_if.frame_open;
  assign u_ctrl_if.processing = u_proc_if.active;
  assign u_ctrl_if.tokens     = u_token_if.count;
  assign u_stat_if.bin_saturated = bin_saturated;

  // Ingest and shot tracker
  kl_ingest u_ingest (
      .clk        (clk),
      .rst_n      (rst_n),
      .tdc_valid  (tdc_valid_i),
      .tdc_time   (tdc_time),
      .tdc_parity (tdc_parity_i),
      .shot_strobe(shot_strobe_i),
      .shot_id    (shot_id_i),
      .ctrl       (u_ctrl_if),
      .evt        (u_evt_if),
      .frame      (u_frame_if),
      .stat       (u_stat_if)
  );

  // Histogram accumulator
  kl_hist #(
      .LANES(LANES),
      .BINS (BINS)
  ) u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .evt          (u_evt_if),
      .bank0        (u_bank0_if),
      .bank1        (u_bank1_if),
      .bin_saturated(bin_saturated)
  );

  // Frame sequencer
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

  // Pixel engines
  kl_engine #(
      .ENGINE   (0),
      .PILEUP_EN(PILEUP_EN)
  ) u_engine0 (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (u_proc_if),
      .job  (u_job0_if),
      .bank (u_bank0_if),
      .cand (u_cand0_if),
      .snap (u_snap0_if)
  );

  kl_engine #(
      .ENGINE   (1),
      .PILEUP_EN(PILEUP_EN)
  ) u_engine1 (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (u_proc_if),
      .job  (u_job1_if),
      .bank (u_bank1_if),
      .cand (u_cand1_if),
      .snap (u_snap1_if)
  );

  // Weather classifier
  kl_weather #(
      .WEATHER_EN(WEATHER_EN)
  ) u_weather (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (u_proc_if),
      .cand0(u_cand0_if),
      .cand1(u_cand1_if),
      .pix  (u_pixrec_if),
      .stat (u_stat_if)
  );

  // Record formatter, output FIFO and snapshot packer
  kl_record #(
      .SNAPSHOT_EN(SNAPSHOT_EN)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .token      (u_token_if),
      .pix        (u_pixrec_if),
      .proc       (u_proc_if),
      .snap0      (u_snap0_if),
      .snap1      (u_snap1_if),
      .stat       (u_stat_if),
      .rec_tvalid (rec_tvalid_o),
      .rec_tready (rec_tready_i),
      .rec_tdata  (rec_tdata_o),
      .rec_tlast  (rec_tlast_o),
      .snap_tvalid(snap_tvalid_o),
      .snap_tready(snap_tready_i),
      .snap_tdata (snap_tdata_o),
      .snap_tlast (snap_tlast_o)
  );

  // Register file
  kl_regs #(
      .PILEUP_EN  (PILEUP_EN),
      .WEATHER_EN (WEATHER_EN),
      .SNAPSHOT_EN(SNAPSHOT_EN)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel_i),
      .penable(penable_i),
      .pwrite (pwrite_i),
      .paddr  (paddr_i),
      .pwdata (pwdata_i),
      .pstrb  (pstrb_i),
      .pprot  (pprot_i),
      .prdata (prdata_o),
      .pready (pready_o),
      .pslverr(pslverr_o),
      .ctrl   (u_ctrl_if),
      .stat   (u_stat_if),
      .irq    (irq_o)
  );

endmodule
