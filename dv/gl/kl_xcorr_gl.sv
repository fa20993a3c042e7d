// Stands in for kl_xcorr in its testbench and runs the synthesized netlist. The cells have no delays,
// so the netlist's clock is delayed here to keep its outputs from changing at the edge where the
// testbench samples them. The bound checkers are left out, because the modules they bind to are
// flattened away in the netlist.
module kl_xcorr
  import kl_xc_pkg::*;
#(
    parameter int LANES        = XC_LANES,
    parameter int CODE_ENTRIES = kl_xc_pkg::CODE_ENTRIES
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
  localparam realtime ClockDelay = 0.5ns;

  initial begin
    if (LANES != XC_LANES || CODE_ENTRIES != kl_xc_pkg::CODE_ENTRIES) begin
      $fatal(1, "the netlist has %0d lanes and %0d entries, not %0d and %0d", XC_LANES,
             kl_xc_pkg::CODE_ENTRIES, LANES, CODE_ENTRIES);
    end
  end

  logic clk_netlist;

  assign #(ClockDelay) clk_netlist = clk;

  kl_xcorr_netlist u_netlist (
      .clk          (clk_netlist),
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
