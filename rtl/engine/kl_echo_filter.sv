// Matched filter of pass 2
//
// A four-tap FIR in transposed form: every new count is registered next to a copy of the taps and
// multiplied by all four taps in the following stage, and the products are added into a chain of
// partial sums, one add per stage. The sum is shifted and saturated to 24 bits. Each slot of the
// stream carries a valid bit and a tag, and the output of a slot that holds no bin is forced to
// zero, so the gaps between pixels read as y = 0.
module kl_echo_filter
  import kl_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [      3:0][7:0] taps,
    input  logic [      3:0]      shift,
    input  logic                  in_valid,
    input  logic [TAG_W-1:0]      in_tag,
    input  logic [  C_W-1:0]      in_count,
    output logic                  out_valid,
    output logic [TAG_W-1:0]      out_tag,
    output logic [  Y_W-1:0]      out_level
);
  localparam int TAPS = 4;
  localparam int PRODUCT_W = C_W + 8;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int CENTRE_DELAY = 2;
  localparam int LATENCY = CENTRE_DELAY + 4;

  logic [C_W-1:0] operand;
  logic [TAPS-1:0][7:0] weight;
  logic [TAPS-1:0][PRODUCT_W-1:0] product;
  logic [PRODUCT_W-1:0] partial1;
  logic [PRODUCT_W:0] partial2;
  logic [SUM_W-1:0] partial3;
  logic [SUM_W-1:0] sum;
  logic [SUM_W-1:0] shifted;
  logic [LATENCY-2:0] valid_pipe;
  logic [LATENCY-2:0][TAG_W-1:0] tag_pipe;

  // Operands, the count of an empty slot taken as zero
  always_ff @(posedge clk) begin
    operand <= in_valid ? in_count : '0;
    weight  <= taps;
  end

  // Products
  always_ff @(posedge clk) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      product[tap] <= operand * weight[tap];
    end
  end

  // Transposed adder chain: sum holds y of the count two slots back
  always_ff @(posedge clk) begin
    partial1 <= product[0];
    partial2 <= partial1 + (PRODUCT_W + 1)'(product[1]);
    partial3 <= partial2 + SUM_W'(product[2]);
    sum <= partial3 + SUM_W'(product[3]);
  end

  // Shift and saturate
  assign shifted = sum >> shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_level <= '0;
    end else begin
      out_valid <= valid_pipe[LATENCY-2];
      if (!valid_pipe[LATENCY-2]) begin
        out_level <= '0;
      end else if (|shifted[SUM_W-1:Y_W]) begin
        out_level <= '1;
      end else begin
        out_level <= shifted[Y_W-1:0];
      end
    end
  end

  // Slot valid and tag, delayed to the slot whose y leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      tag_pipe   <= '0;
      out_tag    <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-3:0], in_valid};
      tag_pipe   <= {tag_pipe[LATENCY-3:0], in_tag};
      out_tag    <= tag_pipe[LATENCY-2];
    end
  end

endmodule
