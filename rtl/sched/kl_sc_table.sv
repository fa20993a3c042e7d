// Two banks of the segment table, the walk on the active one and APB on the idle one.
// Both masters take the bank from the active bank before the edge of their access, so a swap at
// that edge never moves an access to the other bank and no bank is ever reached by both.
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
    output logic                      active_bank,
    output logic                      swap_pending
);

  localparam int Banks = 2;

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
  assign active_bank  = active_q;
  assign swap_pending = pending_q;

endmodule
