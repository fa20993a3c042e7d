// Assertions on the correlator's register file, bound into kl_xc_regs
module kl_xc_regs_chk
  import kl_xc_pkg::*;
#(
    parameter int LANES       = 16,
    parameter int TABLE_DEPTH = 256
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic [XC_ADDR_W-1:0]               paddr,
    input logic [XC_DATA_W-1:0]               pwdata,
    input logic [          3:0]               pstrb,
    input logic [XC_DATA_W-1:0]               prdata,
    input logic                               pready,
    input logic                               pslverr,
    input logic                               irq,
    input logic [ XC_IRQ_W-1:0]               irq_status,
    input logic [ XC_IRQ_W-1:0]               irq_enable,
    input logic [ XC_IRQ_W-1:0]               irq_set,
    input logic                               stat_clear,
    input logic [  2*LANES+2:0]               count_add,
    input logic [  2*LANES+2:0][XC_CNT_W-1:0] count
);

  localparam int COUNTERS = 2 * LANES + 3;

  logic                 setup;
  logic                 access;
  logic                 done;
  logic [XC_ADDR_W-1:0] offset;
  logic                 unmapped;
  logic                 read_only;
  logic [XC_DATA_W-1:0] used_bits;
  logic                 status_write;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign done = access && pready;
  assign offset = {paddr[XC_ADDR_W-1:2], 2'b00};
  assign status_write = done && pwrite && !pslverr && (offset == XC_IRQ_STATUS);

  // Own decode of the register map, with the bits each register may return
  always_comb begin
    unmapped  = 1'b0;
    read_only = 1'b1;
    used_bits = '0;
    if ((offset >= XC_TABLE_BASE) && (offset < XC_TABLE_BASE + 12'(4 * 256))) begin
      unmapped  = (offset - XC_TABLE_BASE) >= 12'(4 * TABLE_DEPTH);
      read_only = 1'b0;
      used_bits = 32'h0000_03FF;
    end else if ((offset >= XC_FWD_BASE) && (offset < XC_FWD_BASE + 12'(4 * LANES))) begin
      used_bits = 32'h0000_FFFF;
    end else if ((offset >= XC_EARLY_BASE) && (offset < XC_EARLY_BASE + 12'(4 * LANES))) begin
      used_bits = 32'h0000_FFFF;
    end else begin
      case (offset)
        XC_CTRL: begin
          read_only = 1'b0;
          used_bits = 32'h0000_00F3;
        end
        XC_STATUS: used_bits = 32'h0073_FFFF;
        XC_IRQ_STATUS, XC_IRQ_ENABLE: begin
          read_only = 1'b0;
          used_bits = 32'h0000_001F;
        end
        XC_MON_CFG: begin
          read_only = 1'b0;
          used_bits = 32'h0FFF_FFFF;
        end
        XC_SHOT_COUNT: used_bits = 32'h0000_FFFF;
        XC_MON_COUNT: used_bits = '1;
        XC_MON_PEAK: used_bits = 32'h00FF_0FFF;
        XC_MON_MEAN: used_bits = 32'h0FFF_0FFF;
        XC_MON_TOTAL_A, XC_MON_TOTAL_B: used_bits = 32'h00FF_FFFF;
        XC_MON_SHOTS: used_bits = 32'h00FF_00FF;
        default: unmapped = 1'b1;
      endcase
    end
  end

  // Reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && (prdata == '0) && !irq);

  // Master rules
  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> !psel || (penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  )));

  // Slave answers
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(rst_n) |-> pready);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);
  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prdata != '0) |-> access && !pwrite && !pslverr);
  a_error_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) done && unmapped |-> pslverr);
  a_error_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite && (pstrb != 4'hF) |-> pslverr);
  a_error_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) done && pwrite && read_only |-> pslverr);
  a_no_error_read :
  assert property (@(posedge clk) disable iff (!rst_n) done && !pwrite && !unmapped |-> !pslverr);
  a_no_error_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite && !unmapped && !read_only && (pstrb == 4'hF) |-> !pslverr);
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pwrite && !pslverr |-> (prdata & ~used_bits) == '0);

  // Interrupt level after every edge
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == ((irq_status & irq_enable) != '0));

  // Status bits: a set always lands, a bit rises only when set and falls only by a write of one
  for (genvar bit_index = 0; bit_index < XC_IRQ_W; bit_index++) begin : g_irq
    a_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_set[bit_index] |=> irq_status[bit_index]);
    a_rise_by_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        !irq_status[bit_index] ##1 irq_status[bit_index] |-> $past(
        irq_set[bit_index]
    ));
    a_fall_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_status[bit_index] ##1 !irq_status[bit_index]
        |-> $past(
        status_write && pwdata[bit_index]
    ));
  end

  // Counters step by their increment and saturate, and a clear leaves zero
  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) !stat_clear |=> count[index] == (($past(
        count[index]
    ) == XC_CNT_MAX) ? XC_CNT_MAX : $past(
        count[index]
    ) + XC_CNT_W'($past(
        count_add[index]
    ))));
    a_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n) stat_clear |=> count[index] == '0);
  end

endmodule
