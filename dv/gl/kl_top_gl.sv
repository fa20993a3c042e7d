// Stands in for kl_top in the top-level testbench and runs the synthesized netlist of the default
// build. The netlist's cells have no delays, so its clock is delayed here to keep its outputs and
// registers from changing at the edge where the testbench samples them. The engines' bank ports are
// rebuilt from the netlist's registers for the histogram monitor, and the macros start from random
// words drawn from the seed. The bound checkers of rtl/chk are left out, because the modules they
// bind to are flattened away in the netlist.
module kl_top
  import kl_pkg::*;
#(
    parameter int PILEUP_EN   = 1,
    parameter int WEATHER_EN  = 1,
    parameter int SNAPSHOT_EN = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [           LANES-1:0]  tdc_valid_i,
    input  logic [      LANES*TS_W-1:0]  tdc_time_i,
    input  logic [           LANES-1:0]  tdc_parity_i,
    input  logic                         shot_strobe_i,
    input  logic [       SHOT_ID_W-1:0]  shot_id_i,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic [                11:0]  paddr_i,
    input  logic [                31:0]  pwdata_i,
    input  logic [                 3:0]  pstrb_i,
    input  logic [                 2:0]  pprot_i,
    output logic [                31:0]  prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    output logic                         rec_tvalid_o,
    input  logic                         rec_tready_i,
    output logic [                63:0]  rec_tdata_o,
    output logic                         rec_tlast_o,
    output logic                         snap_tvalid_o,
    input  logic                         snap_tready_i,
    output logic [                63:0]  snap_tdata_o,
    output logic                         snap_tlast_o,
    output logic                         irq_o
);
  localparam realtime ClockDelay = 0.5ns;

  initial begin
    if (PILEUP_EN != 1 || WEATHER_EN != 1 || SNAPSHOT_EN != 1) begin
      $fatal(1, "the netlist is the default build, not %0d%0d%0d", PILEUP_EN, WEATHER_EN,
             SNAPSHOT_EN);
    end
  end

  logic clk_netlist;

  assign #(ClockDelay) clk_netlist = clk;

  kl_top_netlist u_netlist (
      .clk          (clk_netlist),
      .rst_n        (rst_n),
      .tdc_valid_i  (tdc_valid_i),
      .tdc_time_i   (tdc_time_i),
      .tdc_parity_i (tdc_parity_i),
      .shot_strobe_i(shot_strobe_i),
      .shot_id_i    (shot_id_i),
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
      .rec_tvalid_o (rec_tvalid_o),
      .rec_tready_i (rec_tready_i),
      .rec_tdata_o  (rec_tdata_o),
      .rec_tlast_o  (rec_tlast_o),
      .snap_tvalid_o(snap_tvalid_o),
      .snap_tready_i(snap_tready_i),
      .snap_tdata_o (snap_tdata_o),
      .snap_tlast_o (snap_tlast_o),
      .irq_o        (irq_o)
  );

  // Bank ports from the engines' request registers and the accumulator's response registers
  logic [ENGINES-1:0]                  requesting;
  logic [ENGINES-1:0][            1:0] req_phase;
  logic [ENGINES-1:0][     LANE_W-1:0] req_lane;
  logic [ENGINES-1:0]                  req_bank;
  logic [ENGINES-1:0][WORD_ADDR_W-1:0] req_word;
  logic [ENGINES-1:0]                  rsp_valid;
  logic [ENGINES-1:0][     WORD_W-1:0] rsp_data;

`include "kl_gl_taps.svh"
`include "kl_gl_start.svh"

  kl_bank_if u_bank0_if ();
  kl_bank_if u_bank1_if ();

  assign u_bank0_if.req_valid = requesting[0] && req_phase[0] == '0;
  assign u_bank0_if.req_lane  = req_lane[0];
  assign u_bank0_if.req_bank  = req_bank[0];
  assign u_bank0_if.req_word  = req_word[0];
  assign u_bank0_if.rsp_valid = rsp_valid[0];
  assign u_bank0_if.rsp_data  = rsp_data[0];
  assign u_bank1_if.req_valid = requesting[1] && req_phase[1] == '0;
  assign u_bank1_if.req_lane  = req_lane[1];
  assign u_bank1_if.req_bank  = req_bank[1];
  assign u_bank1_if.req_word  = req_word[1];
  assign u_bank1_if.rsp_valid = rsp_valid[1];
  assign u_bank1_if.rsp_data  = rsp_data[1];

endmodule
