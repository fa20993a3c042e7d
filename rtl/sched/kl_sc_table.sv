// Two banks of the segment table, the walk on the active one and APB on the idle one.
// Both masters take the bank from the active bank before the edge of their access, so a swap at
// that edge never moves an access to the other bank and no bank is ever reached by both. Flops
// beside each bank hold the LAST bit of every entry, from which we give the walk the index of the
// active bank's last segment.
module kl_sc_table
  import kl_sc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      swap,
    input  logic                      locked,
    input  logic                      rise,
    input  logic                      walk_read,
    input  logic     [SEG_ADDR_W-1:0] walk_addr,
    output segment_t                  walk_data,
    input  logic                      port_read,
    input  logic                      port_write,
    input  logic     [SEG_ADDR_W-1:0] port_addr,
    input  logic     [     SEG_W-1:0] port_wdata,
    output logic     [     SEG_W-1:0] port_rdata,
    output logic     [SEG_ADDR_W-1:0] last_index,
    output logic                      active_bank,
    output logic                      swap_pending
);

  localparam int Banks = 2;
  localparam int GroupSize = 8;
  localparam int Groups = SEGMENTS / GroupSize;
  localparam int GroupW = $clog2(GroupSize);
  localparam logic [SEG_ADDR_W-1:0] LastEntry = SEG_ADDR_W'(SEGMENTS - 1);
  localparam int LastBit = PHASE_W + REGION_W + 1;

  logic active_q;
  logic pending_q;
  logic swap_now;
  logic walk_bank_q;
  logic port_bank_q;

  logic [Banks-1:0] walk_access;
  logic [Banks-1:0] port_access;
  logic [Banks-1:0][SEG_W-1:0] bank_rdata;

  // Swap: at once while not Locked, otherwise at the next accepted rising edge
  assign swap_now = (swap && !locked) || (pending_q && (rise || !locked));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (swap_now) begin
        active_q <= !active_q;
      end
      pending_q <= !swap_now && (pending_q || swap);
    end
  end

  // Banks
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [SEG_ADDR_W-1:0] addr;

    assign walk_access[bank] = walk_read && (active_q == 1'(bank));
    assign port_access[bank] = (port_read || port_write) && (active_q != 1'(bank));
    assign addr = (active_q == 1'(bank)) ? walk_addr : port_addr;

    kl_ram_1rw #(
        .DEPTH(SEGMENTS),
        .WIDTH(SEG_W)
    ) u_ram (
        .clk  (clk),
        .en   (walk_access[bank] || port_access[bank]),
        .we   (port_write && port_access[bank]),
        .addr (addr),
        .wdata(port_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // LAST bits, written with their entry
  logic [Banks-1:0][SEGMENTS-1:0] last_bits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_bits_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (port_write && port_access[bank]) begin
          last_bits_q[bank][port_addr] <= port_wdata[LastBit];
        end
      end
    end
  end

  // Last segment of the active bank: the first entry with LAST set, or the final entry. The bits
  // are searched in groups of eight to keep the priority chains short.
  logic [SEGMENTS-1:0] active_last;
  logic [Groups-1:0] group_any;
  logic [Groups-1:0][GroupW-1:0] group_first;
  logic [SEG_ADDR_W-1:0] last_index_d;
  logic [SEG_ADDR_W-1:0] last_index_q;

  assign active_last = last_bits_q[active_q];

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_any[group]   = |active_last[group*GroupSize+:GroupSize];
      group_first[group] = '0;
      for (int entry = GroupSize - 1; entry >= 0; entry--) begin
        if (active_last[group*GroupSize+entry]) begin
          group_first[group] = GroupW'(entry);
        end
      end
    end
    last_index_d = LastEntry;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        last_index_d = {(SEG_ADDR_W - GroupW)'(group), group_first[group]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_index_q <= LastEntry;
    end else begin
      last_index_q <= last_index_d;
    end
  end

  // Read data, from the bank each master read last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_bank_q <= 1'b0;
      port_bank_q <= 1'b0;
    end else begin
      if (walk_read) begin
        walk_bank_q <= active_q;
      end
      if (port_read) begin
        port_bank_q <= !active_q;
      end
    end
  end

  assign walk_data    = segment_t'(bank_rdata[walk_bank_q]);
  assign port_rdata   = bank_rdata[port_bank_q];
  assign last_index   = last_index_q;
  assign active_bank  = active_q;
  assign swap_pending = pending_q;

endmodule
