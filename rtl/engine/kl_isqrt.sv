// Integer square root, one result bit per cycle
// A restoring digit-by-digit root: each step brings down two radicand bits and subtracts the trial
// value 4r + 1 when it fits. The root is floor(sqrt(radicand)) and holds from done until the next
// start.
module kl_isqrt #(
    parameter int IN_W = 24
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [  IN_W-1:0] radicand,
    output logic              done,
    output logic [IN_W/2-1:0] root
);

  localparam int OUT_W = IN_W / 2;
  localparam int REM_W = OUT_W + 2;
  localparam int STEP_W = $clog2(OUT_W + 1);

  logic [  IN_W-1:0] bits_q;
  logic [ OUT_W-1:0] rem_q;
  logic [ OUT_W-1:0] root_q;
  logic [STEP_W-1:0] steps_q;
  logic              done_q;

  logic [ REM_W-1:0] rem_next;
  logic [ REM_W-1:0] trial;
  logic              fits;

  // The remainder before a step is below 2^OUT_W, so only the last step's can be wider
  assign rem_next = {rem_q, bits_q[IN_W-1-:2]};
  assign trial    = {root_q, 2'b01};
  assign fits     = rem_next >= trial;

  // Step control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= steps_q == STEP_W'(1);
      if (start) begin
        steps_q <= STEP_W'(OUT_W);
      end else if (steps_q != '0) begin
        steps_q <= steps_q - 1'b1;
      end
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (start) begin
      bits_q <= radicand;
      rem_q  <= '0;
      root_q <= '0;
    end else if (steps_q != '0) begin
      bits_q <= bits_q << 2;
      rem_q  <= OUT_W'(fits ? rem_next - trial : rem_next);
      root_q <= {root_q[OUT_W-2:0], fits};
    end
  end

  assign done = done_q;
  assign root = root_q;

endmodule
