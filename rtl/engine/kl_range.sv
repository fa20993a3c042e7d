// Sub-bin offset and range of one candidate
//
// The divider's quotient is clamped to half a bin and signed, added to the bin and the range offset
// in 1/256 bin, and multiplied by the range scale, all signed and wide enough for the extreme
// settings. The result is clamped to the 20-bit range field, with a flag when it was outside.
module kl_range
  import kl_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic signed [       15:0] range_offset,
    input  logic        [       15:0] range_scale,
    input  logic                      in_valid,
    input  logic        [  BIN_W-1:0] in_bin,
    input  logic        [ FRAC_W-1:0] in_quotient,
    input  logic                      in_overflow,
    input  logic                      in_negative,
    input  logic        [  TAG_W-1:0] in_tag,
    output logic                      out_valid,
    output logic signed [ FRAC_W-1:0] out_frac,
    output logic        [RANGE_W-1:0] out_range,
    output logic                      out_clamp,
    output logic        [  TAG_W-1:0] out_tag
);
  localparam int STAGES = 4;
  localparam int SUBBIN_W = 8;
  localparam int POS_W = BIN_W + SUBBIN_W + 3;
  localparam int PRODUCT_W = POS_W + 17;
  localparam int SCALE_SHIFT = 15;
  localparam int RESULT_W = PRODUCT_W - SCALE_SHIFT;
  localparam logic [FRAC_W-1:0] HALF_BIN = FRAC_W'(2 ** (SUBBIN_W - 1));
  localparam logic signed [RESULT_W-1:0] RANGE_TOP = RESULT_W'(2 ** RANGE_W - 1);

  logic [STAGES-2:0] valid;
  logic [TAG_W-1:0] tag[STAGES];
  logic [BIN_W-1:0] bin;
  logic [FRAC_W-1:0] magnitude;
  logic signed [FRAC_W-1:0] frac[1:STAGES-1];
  logic signed [POS_W-1:0] pos;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [RESULT_W-1:0] result;

  // Stage 0: offset clamped to half a bin, then signed
  assign magnitude = (in_overflow || in_quotient > HALF_BIN) ? HALF_BIN : in_quotient;

  always_ff @(posedge clk) begin
    bin <= in_bin;
    frac[1] <= in_negative ? -$signed(magnitude) : $signed(magnitude);
  end

  // Stage 1: position in 1/256 bin
  always_ff @(posedge clk) begin
    pos <= POS_W'($signed(
        {1'b0, bin, {SUBBIN_W{1'b0}}}
    )) + POS_W'(frac[1]) - (POS_W'(range_offset) <<< 4);
    frac[2] <= frac[1];
  end

  // Stage 2: scale
  always_ff @(posedge clk) begin
    product <= pos * $signed({1'b0, range_scale});
    frac[3] <= frac[2];
  end

  // Stage 3: shift and clamp
  assign result = RESULT_W'(product >>> SCALE_SHIFT);

  always_ff @(posedge clk) begin
    out_frac <= frac[3];
    if (result < 0) begin
      out_range <= '0;
      out_clamp <= 1'b1;
    end else if (result > RANGE_TOP) begin
      out_range <= '1;
      out_clamp <= 1'b1;
    end else begin
      out_range <= RANGE_W'(result);
      out_clamp <= 1'b0;
    end
  end

  // Valid and tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      out_valid <= 1'b0;
    end else begin
      valid <= {valid[STAGES-3:0], in_valid};
      out_valid <= valid[STAGES-2];
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag[stage] <= tag[stage-1];
    end
  end

  assign out_tag = tag[STAGES-1];

endmodule
