// Layout wrapper of kl_xcorr, whose ports are flat already
module kl_xcorr_flat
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

  kl_xcorr #(
      .LANES       (LANES),
      .CODE_ENTRIES(CODE_ENTRIES),
      .MON_BINS    (MON_BINS)
  ) u_xcorr (
      .clk          (clk),
      .rst_n        (rst_n),
      .tdc_valid_i  (tdc_valid_i),
      .tdc_time_i   (tdc_time_i),
      .tdc_parity_i (tdc_parity_i),
      .shot_strobe_i(shot_strobe_i),
      .shot_id_i    (shot_id_i),
      .evt_valid_o  (evt_valid_o),
      .evt_time_o   (evt_time_o),
      .evt_parity_o (evt_parity_o),
      .shot_strobe_o(shot_strobe_o),
      .shot_id_o    (shot_id_o),
      .code_delay_o (code_delay_o),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_o)
  );

endmodule
