// Coded-shot correlator with flat ports around the sequencer, the de-hop lanes, the interference
// monitor and the register file. Events and strobes take three edges from input to output.
// The units talk through the interfaces declared here, so this file only wires them.
module kl_xcorr
  import kl_xc_pkg::*;
#(
    parameter int LANES        = XC_LANES,
    parameter int CODE_ENTRIES = kl_xc_pkg::CODE_ENTRIES,
    parameter int MON_BINS     = kl_xc_pkg::MON_BINS
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [        LANES-1:0] tdc_valid_i,
    input  logic [LANES*XC_TS_W-1:0] tdc_time_i,
    input  logic [        LANES-1:0] tdc_parity_i,
    input  logic                     shot_strobe_i,
    input  logic [      XC_ID_W-1:0] shot_id_i,
    output logic [        LANES-1:0] evt_valid_o,
    output logic [LANES*XC_TS_W-1:0] evt_time_o,
    output logic [        LANES-1:0] evt_parity_o,
    output logic                     shot_strobe_o,
    output logic [      XC_ID_W-1:0] shot_id_o,
    output logic [      DELAY_W-1:0] code_delay_o,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [    XC_ADDR_W-1:0] paddr_i,
    input  logic [    XC_DATA_W-1:0] pwdata_i,
    input  logic [              3:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [    XC_DATA_W-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o
);

  // Unit interfaces
  kl_xc_cfg_if #(.CODE_ENTRIES(CODE_ENTRIES)) u_cfg_if ();
  kl_xc_shot_if u_shot_if ();
  kl_xc_sample_if #(.LANES(LANES)) u_sample_if ();
  kl_xc_stat_if #(.LANES(LANES)) u_stat_if ();
  kl_xc_mon_if u_mon_if ();

  // Code sequencer
  kl_xc_seq #(
      .CODE_ENTRIES(CODE_ENTRIES)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .shot_strobe_i(shot_strobe_i),
      .shot_id_i    (shot_id_i),
      .shot_strobe_o(shot_strobe_o),
      .shot_id_o    (shot_id_o),
      .code_delay_o (code_delay_o),
      .cfg          (u_cfg_if),
      .shot         (u_shot_if),
      .stat         (u_stat_if)
  );

  // De-hop lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    kl_xc_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .valid_i   (tdc_valid_i[l]),
        .time_i    (tdc_time_i[l*XC_TS_W+:XC_TS_W]),
        .parity_i  (tdc_parity_i[l]),
        .valid_o   (evt_valid_o[l]),
        .time_o    (evt_time_o[l*XC_TS_W+:XC_TS_W]),
        .parity_o  (evt_parity_o[l]),
        .shot      (u_shot_if),
        .event_o   (u_sample_if.valid[l]),
        .raw_time_o(u_sample_if.raw_time[l]),
        .fwd_o     (u_stat_if.fwd[l]),
        .early_o   (u_stat_if.early[l])
    );
  end

  // Interference monitor
  kl_xc_monitor #(
      .LANES(LANES),
      .BINS (MON_BINS)
  ) u_monitor (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (u_cfg_if),
      .shot  (u_shot_if),
      .sample(u_sample_if),
      .result(u_mon_if)
  );

  // Register file
  kl_xc_regs #(
      .LANES       (LANES),
      .CODE_ENTRIES(CODE_ENTRIES)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .cfg      (u_cfg_if),
      .stat     (u_stat_if),
      .mon      (u_mon_if)
  );

endmodule
