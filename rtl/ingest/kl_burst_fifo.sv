// Eight-entry burst FIFO of {bank, bin} between a lane and the accumulator.
// Each entry has an occupied bit, so full and empty are read at the pointers and the per-bank
// busy flags are an OR over the occupied entries. Full does not look at this cycle's pop, which
// keeps the accumulator's ready out of the lane checks.
module kl_burst_fifo
  import kl_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic             push_bank,
    input  logic [BIN_W-1:0] push_bin,
    input  logic             pop,
    output logic             full,
    output logic             head_valid,
    output logic             head_bank,
    output logic [BIN_W-1:0] head_bin,
    output logic [BANKS-1:0] busy
);

  localparam int PTR_W = $clog2(FIFO_DEPTH);

  logic [FIFO_DEPTH-1:0]            occupied_q;
  logic [FIFO_DEPTH-1:0]            bank_q;
  logic [FIFO_DEPTH-1:0][BIN_W-1:0] bin_q;
  logic [     PTR_W-1:0]            write_ptr_q;
  logic [     PTR_W-1:0]            read_ptr_q;

  assign full       = occupied_q[write_ptr_q];
  assign head_valid = occupied_q[read_ptr_q];
  assign head_bank  = bank_q[read_ptr_q];
  assign head_bin   = bin_q[read_ptr_q];

  // Occupied bits and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q  <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        occupied_q[write_ptr_q] <= 1'b1;
        write_ptr_q             <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        occupied_q[read_ptr_q] <= 1'b0;
        read_ptr_q             <= read_ptr_q + 1'b1;
      end
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= '0;
      bin_q  <= '0;
    end else if (push) begin
      bank_q[write_ptr_q] <= push_bank;
      bin_q[write_ptr_q]  <= push_bin;
    end
  end

  // Banks still waiting here
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      busy[b] = |(occupied_q & (b[0] ? bank_q : ~bank_q));
    end
  end

endmodule
