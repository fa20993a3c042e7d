// Output FIFO of the record stream, a RAM with a three-entry output stage
// Beats are written into the RAM and read ahead into the output registers, whose head drives the
// stream directly. A read is issued whenever the RAM holds a beat and the stage has room for it
// counting the read still in flight. Three entries keep one beat per cycle without making the RAM
// read enable depend on the sink's ready.
module kl_out_fifo #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int STAGES = 3;
  localparam int STAGE_W = $clog2(STAGES + 1);

  logic [ ADDR_W-1:0] write_ptr_q;
  logic [ ADDR_W-1:0] read_ptr_q;
  logic [   ADDR_W:0] ram_count_q;
  logic               ram_write;
  logic               ram_read;
  logic [  WIDTH-1:0] ram_data;
  logic               read_pending_q;

  logic [STAGE_W-1:0] stage_count_q;
  logic [  WIDTH-1:0] stage_q         [STAGES];
  logic               stage_pop;
  logic [STAGE_W-1:0] stage_load_slot;

  // RAM side
  assign full = ram_count_q == (ADDR_W + 1)'(DEPTH);
  assign ram_write = push && !full;
  assign ram_read = (ram_count_q != '0)
      && ((stage_count_q + STAGE_W'(read_pending_q)) < STAGE_W'(STAGES));

  kl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(read_ptr_q),
      .rd_data(ram_data),
      .wr_en  (ram_write),
      .wr_addr(write_ptr_q),
      .wr_data(push_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
    end
  end

  // Output stage, shifting towards the head on every beat taken
  assign stage_pop = out_valid && out_ready;
  assign stage_load_slot = stage_count_q - STAGE_W'(stage_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_count_q <= '0;
      for (int slot = 0; slot < STAGES; slot++) begin
        stage_q[slot] <= '0;
      end
    end else begin
      stage_count_q <= stage_count_q + STAGE_W'(read_pending_q) - STAGE_W'(stage_pop);
      for (int slot = 0; slot < STAGES; slot++) begin
        if (read_pending_q && (stage_load_slot == STAGE_W'(slot))) begin
          stage_q[slot] <= ram_data;
        end else if (stage_pop && (slot < STAGES - 1)) begin
          stage_q[slot] <= stage_q[slot+1];
        end
      end
    end
  end

  assign out_valid = stage_count_q != '0;
  assign out_data  = stage_q[0];
endmodule
