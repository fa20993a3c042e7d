// Slot edge of a phase, base + floor(phase x period / 2^24), six edges after the phase is given.
// The 24 x 27-bit product is built from four 12 x 14-bit partial products, and the carry out of
// the discarded low 24 bits is found one stage ahead of the high sum. A phase of exactly 2^24, the
// bound of a period's last segment, gives the period itself. The period and base must hold still
// while a phase is in the pipeline.
module kl_sc_edge_mult
  import kl_sc_pkg::*;
(
    input  logic                clk,
    input  logic [   PHASE_W:0] phase,
    input  logic [PERIOD_W-1:0] period,
    input  logic [  TIME_W-1:0] base,
    output logic [  TIME_W-1:0] edge_time
);

  localparam int PhaseLowW = PHASE_W / 2;
  localparam int PhaseHighW = PHASE_W - PhaseLowW;
  localparam int PeriodLowW = PERIOD_W / 2;
  localparam int PeriodHighW = PERIOD_W - PeriodLowW;
  localparam int PartLowW = PhaseLowW + PeriodLowW;
  localparam int PartHighW = PhaseLowW + PeriodHighW;
  localparam int RowW = PhaseLowW + PERIOD_W;

  // Operand
  logic [PHASE_W-1:0] phase_q;
  logic full_q;

  always_ff @(posedge clk) begin
    phase_q <= phase[PHASE_W-1:0];
    full_q  <= phase[PHASE_W];
  end

  // Partial products
  logic [PartLowW-1:0] part_low_low_q;
  logic [PartHighW-1:0] part_low_high_q;
  logic [PartLowW-1:0] part_high_low_q;
  logic [PartHighW-1:0] part_high_high_q;
  logic full_1_q;

  logic [PhaseLowW-1:0] phase_low;
  logic [PhaseHighW-1:0] phase_high;
  logic [PeriodLowW-1:0] period_low;
  logic [PeriodHighW-1:0] period_high;

  assign phase_low   = phase_q[PhaseLowW-1:0];
  assign phase_high  = phase_q[PHASE_W-1:PhaseLowW];
  assign period_low  = period[PeriodLowW-1:0];
  assign period_high = period[PERIOD_W-1:PeriodLowW];

  always_ff @(posedge clk) begin
    part_low_low_q   <= PartLowW'(phase_low) * PartLowW'(period_low);
    part_low_high_q  <= PartHighW'(phase_low) * PartHighW'(period_high);
    part_high_low_q  <= PartLowW'(phase_high) * PartLowW'(period_low);
    part_high_high_q <= PartHighW'(phase_high) * PartHighW'(period_high);
    full_1_q         <= full_q;
  end

  // Rows: the low and high halves of the phase times the whole period. The low 12 bits of the
  // low row can never carry into the product bits we keep, so they are dropped.
  logic [RowW-1:0] row_low;
  logic [RowW-PhaseLowW-1:0] row_low_q;
  logic [RowW-1:0] row_high_q;
  logic full_2_q;

  logic unused_row_low;

  assign row_low = RowW'(part_low_low_q) + (RowW'(part_low_high_q) << PeriodLowW);
  assign unused_row_low = ^row_low[PhaseLowW-1:0];

  always_ff @(posedge clk) begin
    row_low_q  <= row_low[RowW-1:PhaseLowW];
    row_high_q <= RowW'(part_high_low_q) + (RowW'(part_high_high_q) << PeriodLowW);
    full_2_q   <= full_1_q;
  end

  // Carry out of the low 24 bits of row_low + row_high x 2^12
  logic [PhaseHighW:0] low_sum;
  logic carry_q;
  logic [RowW-PHASE_W-1:0] row_low_top_q;
  logic [RowW-PhaseLowW-1:0] row_high_top_q;
  logic full_3_q;

  assign low_sum = (PhaseHighW + 1)'(row_low_q[PhaseHighW-1:0]) +
      (PhaseHighW + 1)'(row_high_q[PhaseHighW-1:0]);

  always_ff @(posedge clk) begin
    carry_q        <= low_sum[PhaseHighW];
    row_low_top_q  <= row_low_q[RowW-PhaseLowW-1:PhaseHighW];
    row_high_top_q <= row_high_q[RowW-1:PhaseLowW];
    full_3_q       <= full_2_q;
  end

  // Product bits 50 to 24
  logic [PERIOD_W-1:0] scaled_q;

  always_ff @(posedge clk) begin
    if (full_3_q) begin
      scaled_q <= period;
    end else begin
      scaled_q <= PERIOD_W'(row_high_top_q) + PERIOD_W'(row_low_top_q) + PERIOD_W'(carry_q);
    end
  end

  // Edge
  logic [TIME_W-1:0] edge_q;

  always_ff @(posedge clk) begin
    edge_q <= base + TIME_W'(scaled_q);
  end

  assign edge_time = edge_q;

endmodule
