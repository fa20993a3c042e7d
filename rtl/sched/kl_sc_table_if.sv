// APB access to the idle bank of the segment table
interface kl_sc_table_if;
  import kl_sc_pkg::*;

  // Read at the coming edge (the setup edge), data valid after it; write at the coming edge
  logic                  read;
  logic                  write;
  logic [SEG_ADDR_W-1:0] addr;
  logic [SEG_W-1:0]      wdata;
  logic [SEG_W-1:0]      rdata;

  modport regs(output read, output write, output addr, output wdata, input rdata);
  modport planner(input read, input write, input addr, input wdata, output rdata);
endinterface
