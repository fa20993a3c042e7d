// Pipelined restoring divider
//
// One quotient bit per stage, most significant first: a stage subtracts the shifted divisor when
// it fits into the remainder. The first stage also flags a quotient that does not fit in
// QUOTIENT_W bits, in which case the quotient bits are meaningless. A new division can start every
// cycle, and the result leaves QUOTIENT_W cycles later with its tag. The divisor must not be zero.
module kl_divider #(
    parameter int DIVIDEND_W = 32,
    parameter int DIVISOR_W  = 26,
    parameter int QUOTIENT_W = 9,
    parameter int TAG_W      = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [DIVIDEND_W-1:0] in_dividend,
    input  logic [ DIVISOR_W-1:0] in_divisor,
    input  logic [     TAG_W-1:0] in_tag,
    output logic                  out_valid,
    output logic [QUOTIENT_W-1:0] out_quotient,
    output logic                  out_overflow,
    output logic [     TAG_W-1:0] out_tag
);
  localparam int SHIFTED_W = DIVISOR_W + QUOTIENT_W;
  localparam int TRIAL_W = ((DIVIDEND_W > SHIFTED_W) ? DIVIDEND_W : SHIFTED_W) + 1;

  logic [QUOTIENT_W-1:0] valid;
  logic [DIVIDEND_W-1:0] remainder[QUOTIENT_W];
  logic [DIVISOR_W-1:0] divisor[QUOTIENT_W];
  logic [QUOTIENT_W-1:0] quotient[QUOTIENT_W];
  logic [QUOTIENT_W-1:0] overflow;
  logic [TAG_W-1:0] tag[QUOTIENT_W];

  // Quotient bits, most significant first
  for (genvar stage = 0; stage < QUOTIENT_W; stage++) begin : g_stage
    localparam int BIT = QUOTIENT_W - 1 - stage;

    logic stage_valid;
    logic [DIVIDEND_W-1:0] stage_remainder;
    logic [DIVISOR_W-1:0] stage_divisor;
    logic [QUOTIENT_W-1:0] stage_quotient;
    logic stage_overflow;
    logic [TAG_W-1:0] stage_tag;
    logic [TRIAL_W-1:0] trial;

    if (stage == 0) begin : g_first
      assign stage_valid = in_valid;
      assign stage_remainder = in_dividend;
      assign stage_divisor = in_divisor;
      assign stage_quotient = '0;
      assign stage_overflow = TRIAL_W'(in_dividend) >= (TRIAL_W'(in_divisor) << QUOTIENT_W);
      assign stage_tag = in_tag;
    end else begin : g_next
      assign stage_valid = valid[stage-1];
      assign stage_remainder = remainder[stage-1];
      assign stage_divisor = divisor[stage-1];
      assign stage_quotient = quotient[stage-1];
      assign stage_overflow = overflow[stage-1];
      assign stage_tag = tag[stage-1];
    end

    assign trial = TRIAL_W'(stage_remainder) - (TRIAL_W'(stage_divisor) << BIT);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[stage] <= 1'b0;
      end else begin
        valid[stage] <= stage_valid;
      end
    end

    always_ff @(posedge clk) begin
      divisor[stage] <= stage_divisor;
      overflow[stage] <= stage_overflow;
      tag[stage] <= stage_tag;
      if (!trial[TRIAL_W-1]) begin
        remainder[stage] <= trial[DIVIDEND_W-1:0];
        quotient[stage]  <= stage_quotient | (QUOTIENT_W'(1) << BIT);
      end else begin
        remainder[stage] <= stage_remainder;
        quotient[stage]  <= stage_quotient;
      end
    end
  end

  assign out_valid = valid[QUOTIENT_W-1];
  assign out_quotient = quotient[QUOTIENT_W-1];
  assign out_overflow = overflow[QUOTIENT_W-1];
  assign out_tag = tag[QUOTIENT_W-1];

endmodule
