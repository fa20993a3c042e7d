// Echo detector of pass 2
//
// Filtered levels stream through a delay line, one per cycle, and a bin is judged when it sits at
// the centre of its +-32 window. Each later stage reads the same line a fixed number of places
// further on, so a maximum carries only its own results down the pipeline and a new one can start
// every cycle. The stages find the nearest higher level on each side, take the side minima in min
// trees over the part of each side that is both short of that level and within BASE_HALF bins,
// test the prominence over the higher minimum, and measure width, rise and area at half
// prominence, the area from two taps of a line of running sums. The noise term of the prominence
// and keep tests is scaled by the square root of the gain code of the maximum's bin, which rides
// along the line next to its level. A maximum leaves with its class, protection and the terms of
// its sub-bin offset.
module kl_echo_detect
  import kl_pkg::*;
  import kl_coates_tables_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic     [MEAS_W-1:0]              base_half,
    input  logic     [MEAS_W-1:0]              hard_width,
    input  logic     [MEAS_W-1:0]              soft_width,
    input  logic     [       7:0]              hard_ratio,
    input  logic     [       7:0]              soft_ratio,
    input  logic     [ BIN_W-1:0]              near_bin,
    input  logic     [       7:0]              prom_k,
    input  logic     [       7:0]              keep_k,
    input  logic     [       1:0][    Y_W-1:0] threshold,
    input  logic     [       1:0][FLOOR_W-1:0] floor_level,
    input  logic     [       1:0][ SQRT_W-1:0] noise,
    input  logic                               in_valid,
    input  logic                               in_last,
    input  logic                               in_ctx,
    input  logic     [GAIN_W-1:0]              in_gain,
    input  logic     [   Y_W-1:0]              in_level,
    output logic                               cand_valid,
    output kl_cand_t                           cand,
    output logic     [   Y_W-1:0]              cand_num,
    output logic                               cand_num_negative,
    output logic     [   Y_W+1:0]              cand_den,
    output logic                               end_valid,
    output logic                               end_ctx
);
  localparam int HALF = WINDOW_HALF;
  localparam int LEVEL_W = Y_W;
  localparam int RATIO_W = Y_W + 8;
  localparam int DIST_W = $clog2(HALF + 2);
  localparam int EXTENT_W = DIST_W + 1;
  localparam int GAIN_SHIFT = 4;  // SQRT_GAIN is 8 sqrt(g) and g is UQ6.2, so unity is 16
  localparam int NOISE_GAIN_W = SQRT_W + SQRT_GAIN_W - GAIN_SHIFT;
  localparam int LIMIT_W = NOISE_GAIN_W + 8;

  // Pipeline stages, numbered by how far the window has moved on since the centre
  localparam int STAGE_PEAK = 0;
  localparam int STAGE_MIN = 1;
  localparam int STAGE_SCALE = 1;
  localparam int STAGE_OFFSET = 2;
  localparam int STAGE_LIMIT = 2;
  localparam int STAGE_KEEP = 3;
  localparam int STAGE_BASE = 6;
  localparam int STAGE_HALF = 7;
  localparam int STAGE_PROBE = 8;
  localparam int STAGE_WIDTH = 9;
  localparam int STAGE_AREA = 10;
  localparam int STAGE_NET = 11;

  localparam int LINE = 2 * HALF + 1 + STAGE_PROBE;
  localparam int SUM_LINE = 2 * HALF + 2;
  localparam int TAP_W = $clog2(SUM_LINE);

  // Fields that ride along with a maximum, each filled in by the stage that computes it
  typedef struct packed {
    logic                    ctx;
    logic [BIN_W-1:0]        bin;
    logic [Y_W-1:0]          peak;
    logic [Y_W-1:0]          num;
    logic                    num_negative;
    logic [Y_W:0]            den_half;
    logic [SQRT_GAIN_W-1:0]  root_gain;
    logic [NOISE_GAIN_W-1:0] noise_gain;
    logic [LIMIT_W-1:0]      prom_limit;
    logic [LIMIT_W-1:0]      keep_limit;
    logic [Y_W-1:0]          floor_gap;
    logic                    above_floor;
    logic                    keep_ok;
    logic [LEVEL_W-1:0]      base;
    logic [RATIO_W-1:0]      hard_product;
    logic [RATIO_W-1:0]      soft_product;
    logic [INTENSITY_W-1:0]  intensity;
    logic [DIST_W-1:0]       rise;
    logic [EXTENT_W-1:0]     span;
    logic [MEAS_W-1:0]       width;
    logic                    narrow;
    logic                    protect;
  } carry_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic ctx;
  } slot_t;

  function automatic logic [LEVEL_W-1:0] lower(input logic [LEVEL_W-1:0] a,
                                               input logic [LEVEL_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Minimum of a pair of levels as far as the side range reaches, which is both, the near one or none
  function automatic logic [LEVEL_W-1:0] pair_min(
      input logic [1:0] reach, input logic [LEVEL_W-1:0] near, input logic [LEVEL_W-1:0] far);
    if (reach[1]) begin
      return lower(near, far);
    end else if (reach[0]) begin
      return near;
    end
    return '1;
  endfunction

  // Window lines
  logic [LEVEL_W-1:0] level_line[LINE];
  logic [AREA_W-1:0] sum_line[SUM_LINE];
  slot_t tag_line[HALF+1];
  logic [GAIN_W-1:0] gain_line[HALF+1];
  logic [BIN_W-1:0] centre_bin;

  // Stage results
  carry_t carry[STAGE_NET+1];
  logic [STAGE_NET:0] alive;
  logic [STAGE_NET:0] last_slot;
  logic [LEVEL_W-1:0] peak_left;
  logic [LEVEL_W-1:0] peak_right;
  logic [HALF-1:0] higher_left;
  logic [HALF-1:0] higher_right;
  logic [HALF-1:0] near_mask;
  logic [HALF-1:0] inside_left;
  logic [HALF-1:0] inside_right;
  logic [HALF/2-1:0][LEVEL_W-1:0] pair_left;
  logic [HALF/2-1:0][LEVEL_W-1:0] pair_right;
  logic [HALF/2-1:0][LEVEL_W-1:0] min1_left;
  logic [HALF/2-1:0][LEVEL_W-1:0] min1_right;
  logic [HALF/4-1:0][LEVEL_W-1:0] min2_left;
  logic [HALF/4-1:0][LEVEL_W-1:0] min2_right;
  logic [HALF/8-1:0][LEVEL_W-1:0] min3_left;
  logic [HALF/8-1:0][LEVEL_W-1:0] min3_right;
  logic [HALF/16-1:0][LEVEL_W-1:0] min4_left;
  logic [HALF/16-1:0][LEVEL_W-1:0] min4_right;
  logic [LEVEL_W-1:0] min5_left;
  logic [LEVEL_W-1:0] min5_right;
  logic signed [Y_W:0] numerator;
  logic signed [Y_W:0] floor_gap;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SQRT_W+SQRT_GAIN_W-1:0] noise_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Y_W:0] den_half;
  logic num_negative;
  logic [Y_W-1:0] num_magnitude;
  logic [LEVEL_W-1:0] prom;
  logic [LEVEL_W-1:0] half_level;
  logic prom_ok;
  logic [HALF-1:0] below_left;
  logic [HALF-1:0] below_right;
  logic [DIST_W-1:0] left_width;
  logic [DIST_W-1:0] right_width;
  logic [EXTENT_W-1:0] span;
  logic [TAP_W-1:0] right_tap;
  logic [TAP_W-1:0] left_tap;
  logic [AREA_W-1:0] right_sum;
  logic [AREA_W-1:0] left_sum;
  logic [AREA_W-1:0] area_sum;
  logic [AREA_W-1:0] base_area;
  logic [AREA_W-1:0] area;
  logic [AREA_W+3:0] area_scaled;
  logic is_hard;
  logic is_soft;

  // Level line, with zeros in the gaps
  always_ff @(posedge clk) begin
    level_line[0] <= in_level;
    for (int pos = 1; pos < LINE; pos++) begin
      level_line[pos] <= level_line[pos-1];
    end
  end

  // Slot tags up to the centre, and the bin at the centre
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int pos = 0; pos <= HALF; pos++) begin
        tag_line[pos] <= '0;
      end
      centre_bin <= '0;
    end else begin
      tag_line[0] <= '{valid: in_valid, last: in_valid && in_last, ctx: in_ctx};
      for (int pos = 1; pos <= HALF; pos++) begin
        tag_line[pos] <= tag_line[pos-1];
      end
      centre_bin <= tag_line[HALF].valid ? centre_bin + 1'b1 : '0;
    end
  end

  // Gain codes up to the centre. The line is not reset, and pass 2 fills it with zeros before the
  // first pixel.
  always_ff @(posedge clk) begin
    gain_line[0] <= in_gain;
    for (int pos = 1; pos <= HALF; pos++) begin
      gain_line[pos] <= gain_line[pos-1];
    end
  end

  // Running sums, modulo 2^32, of the level that enters the area tap. Only the first sum is reset,
  // because a level that is still unknown after reset would poison it for good.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_line[0] <= '0;
    end else if (tag_line[STAGE_AREA-1].valid) begin
      sum_line[0] <= sum_line[0] + AREA_W'(level_line[STAGE_AREA-1]);
    end
    for (int pos = 1; pos < SUM_LINE; pos++) begin
      sum_line[pos] <= sum_line[pos-1];
    end
  end

  // Stage 0: local maximum and the levels above it
  always_ff @(posedge clk) begin
    for (int distance = 1; distance <= HALF; distance++) begin
      higher_left[distance-1]  <= level_line[HALF+distance] > level_line[HALF];
      higher_right[distance-1] <= level_line[HALF-distance] > level_line[HALF];
    end
    peak_left  <= level_line[HALF+1];
    peak_right <= level_line[HALF-1];
  end

  // Baseline reach, the distances up to BASE_HALF. We register it because the parameter holds for
  // a whole frame, which keeps the compare out of the side-range path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_mask <= '0;
    end else begin
      for (int distance = 1; distance <= HALF; distance++) begin
        near_mask[distance-1] <= base_half >= MEAS_W'(distance);
      end
    end
  end

  // Stage 1: side ranges up to the nearest higher level and within the baseline reach, first min
  // level. The ranges are prefix ORs of the higher flags in log depth, and the pair minima are
  // taken while the ranges settle.
  always_comb begin
    logic [HALF-1:0] blocked_left;
    logic [HALF-1:0] blocked_right;
    blocked_left  = higher_left;
    blocked_right = higher_right;
    for (int step = 1; step < HALF; step = 2 * step) begin
      blocked_left  = blocked_left | (blocked_left << step);
      blocked_right = blocked_right | (blocked_right << step);
    end
    inside_left  = ~blocked_left & near_mask;
    inside_right = ~blocked_right & near_mask;
    for (int pair = 0; pair < HALF / 2; pair++) begin
      pair_left[pair] = pair_min(
        inside_left[2*pair+:2],
        level_line[HALF+2*pair+1+STAGE_MIN],
        level_line[HALF+2*pair+2+STAGE_MIN]
      );
      pair_right[pair] = pair_min(
        inside_right[2*pair+:2],
        level_line[HALF-2*pair-1+STAGE_MIN],
        level_line[HALF-2*pair-2+STAGE_MIN]
      );
    end
  end

  always_ff @(posedge clk) begin
    min1_left <= pair_left;
    min1_right <= pair_right;
    numerator <= $signed({1'b0, peak_right}) - $signed({1'b0, peak_left});
    den_half <= {carry[STAGE_PEAK].peak, 1'b0} - (Y_W + 1)'(peak_left) - (Y_W + 1)'(peak_right);
    floor_gap <= $signed(
        {1'b0, carry[STAGE_PEAK].peak}
    ) - $signed(
        (Y_W + 1)'(floor_level[carry[STAGE_PEAK].ctx])
    );
  end

  // Stages 2 to 5: min trees
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < HALF / 4; pair++) begin
      min2_left[pair]  <= lower(min1_left[2*pair], min1_left[2*pair+1]);
      min2_right[pair] <= lower(min1_right[2*pair], min1_right[2*pair+1]);
    end
    for (int pair = 0; pair < HALF / 8; pair++) begin
      min3_left[pair]  <= lower(min2_left[2*pair], min2_left[2*pair+1]);
      min3_right[pair] <= lower(min2_right[2*pair], min2_right[2*pair+1]);
    end
    for (int pair = 0; pair < HALF / 16; pair++) begin
      min4_left[pair]  <= lower(min3_left[2*pair], min3_left[2*pair+1]);
      min4_right[pair] <= lower(min3_right[2*pair], min3_right[2*pair+1]);
    end
    min5_left  <= lower(min4_left[0], min4_left[1]);
    min5_right <= lower(min4_right[0], min4_right[1]);
  end

  // Stage 7: prominence and half level
  always_ff @(posedge clk) begin
    prom <= carry[STAGE_BASE].peak - carry[STAGE_BASE].base;
    half_level <= LEVEL_W'(({1'b0, carry[STAGE_BASE].peak} + {1'b0, carry[STAGE_BASE].base}) >> 1);
  end

  // Stage 8: prominence test and half-level crossings
  assign prom_ok = {prom, 4'b0} >= (Y_W + 4)'(carry[STAGE_HALF].prom_limit);

  always_ff @(posedge clk) begin
    for (int distance = 1; distance <= HALF; distance++) begin
      below_left[distance-1]  <= level_line[HALF+distance+STAGE_PROBE] <= half_level;
      below_right[distance-1] <= level_line[HALF-distance+STAGE_PROBE] <= half_level;
    end
  end

  // Stage 9: nearest crossing on each side
  always_comb begin
    left_width  = DIST_W'(HALF + 1);
    right_width = DIST_W'(HALF + 1);
    for (int distance = HALF; distance >= 1; distance--) begin
      if (below_left[distance-1]) begin
        left_width = DIST_W'(distance);
      end
      if (below_right[distance-1]) begin
        right_width = DIST_W'(distance);
      end
    end
  end

  assign span = EXTENT_W'(left_width) + EXTENT_W'(right_width) - 1'b1;

  always_ff @(posedge clk) begin
    right_tap <= TAP_W'(HALF + 1) - TAP_W'(right_width);
    left_tap  <= TAP_W'(HALF) + TAP_W'(left_width);
  end

  // Stage 10: area taps and baseline area
  always_comb begin
    right_sum = '0;
    left_sum  = '0;
    for (int pos = 0; pos < SUM_LINE; pos++) begin
      if (right_tap == TAP_W'(pos)) begin
        right_sum = sum_line[pos];
      end
      if (left_tap == TAP_W'(pos)) begin
        left_sum = sum_line[pos];
      end
    end
  end

  always_ff @(posedge clk) begin
    area_sum  <= right_sum - left_sum;
    base_area <= carry[STAGE_WIDTH].span * carry[STAGE_WIDTH].base;
  end

  // Stage 11: area above the baseline
  always_ff @(posedge clk) begin
    area <= area_sum - base_area;
  end

  // Carried fields, each overwritten at the stage that computes it
  assign num_negative  = numerator[Y_W];
  assign num_magnitude = num_negative ? Y_W'(-numerator) : Y_W'(numerator);
  assign noise_product = noise[carry[STAGE_PEAK].ctx] * carry[STAGE_PEAK].root_gain;

  always_ff @(posedge clk) begin
    carry[STAGE_PEAK] <= '0;
    carry[STAGE_PEAK].ctx <= tag_line[HALF].ctx;
    carry[STAGE_PEAK].bin <= centre_bin;
    carry[STAGE_PEAK].peak <= level_line[HALF];
    carry[STAGE_PEAK].root_gain <= SQRT_GAIN[gain_line[HALF]];
    for (int stage = STAGE_MIN; stage <= STAGE_NET; stage++) begin
      carry[stage] <= carry[stage-1];
    end

    carry[STAGE_SCALE].noise_gain <= noise_product[GAIN_SHIFT+:NOISE_GAIN_W];

    carry[STAGE_OFFSET].num <= num_magnitude;
    carry[STAGE_OFFSET].num_negative <= num_negative;
    carry[STAGE_OFFSET].den_half <= den_half;
    carry[STAGE_OFFSET].floor_gap <= floor_gap[Y_W-1:0];
    carry[STAGE_OFFSET].above_floor <= !floor_gap[Y_W] && floor_gap != '0;

    carry[STAGE_LIMIT].prom_limit <= prom_k * carry[STAGE_LIMIT-1].noise_gain;
    carry[STAGE_LIMIT].keep_limit <= keep_k * carry[STAGE_LIMIT-1].noise_gain;

    carry[STAGE_KEEP].keep_ok <= {carry[STAGE_KEEP-1].floor_gap, 4'b0}
        > (Y_W + 4)'(carry[STAGE_KEEP-1].keep_limit);

    carry[STAGE_BASE].base <= (min5_left > min5_right) ? min5_left : min5_right;

    carry[STAGE_PROBE].hard_product <= prom * hard_ratio;
    carry[STAGE_PROBE].soft_product <= prom * soft_ratio;
    carry[STAGE_PROBE].intensity <= (|prom[Y_W-1:INTENSITY_W]) ? '1 : prom[INTENSITY_W-1:0];

    carry[STAGE_WIDTH].rise <= left_width;
    carry[STAGE_WIDTH].span <= span;
    carry[STAGE_WIDTH].width <= (span > EXTENT_W'(2 ** MEAS_W - 1)) ? '1 : MEAS_W'(span);

    carry[STAGE_AREA].narrow <= carry[STAGE_WIDTH].width <= hard_width;
    carry[STAGE_AREA].protect <= carry[STAGE_WIDTH].width <= hard_width
        && carry[STAGE_WIDTH].above_floor && carry[STAGE_WIDTH].keep_ok;
  end

  // Maxima still in the running, and the end-of-pixel marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive <= '0;
      last_slot <= '0;
    end else begin
      alive[STAGE_PEAK] <= tag_line[HALF].valid
          && level_line[HALF+1] < level_line[HALF]
          && level_line[HALF] >= level_line[HALF-1]
          && level_line[HALF] >= threshold[tag_line[HALF].ctx];
      last_slot[STAGE_PEAK] <= tag_line[HALF].last;
      for (int stage = STAGE_MIN; stage <= STAGE_NET; stage++) begin
        alive[stage] <= alive[stage-1];
        last_slot[stage] <= last_slot[stage-1];
      end
      alive[STAGE_PROBE] <= alive[STAGE_HALF] && prom_ok;
    end
  end

  // Stage 12: class
  assign area_scaled = {area, 4'b0};
  assign is_hard = carry[STAGE_NET].narrow
      && area_scaled <= (AREA_W + 4)'(carry[STAGE_NET].hard_product)
      && carry[STAGE_NET].bin > near_bin;
  assign is_soft = carry[STAGE_NET].width >= soft_width
      || area_scaled >= (AREA_W + 4)'(carry[STAGE_NET].soft_product)
      || carry[STAGE_NET].bin <= near_bin;

  always_ff @(posedge clk) begin
    cand.bin <= carry[STAGE_NET].bin;
    cand.frac <= '0;
    cand.range <= '0;
    cand.range_clamp <= 1'b0;
    cand.peak <= carry[STAGE_NET].peak;
    cand.intensity <= carry[STAGE_NET].intensity;
    cand.width <= carry[STAGE_NET].width;
    cand.rise <= MEAS_W'(carry[STAGE_NET].rise);
    cand.cls <= is_hard ? CLASS_HARD : is_soft ? CLASS_SOFT : CLASS_UNCERTAIN;
    cand.protect <= carry[STAGE_NET].protect;
    cand_num <= carry[STAGE_NET].num;
    cand_num_negative <= carry[STAGE_NET].num_negative;
    cand_den <= {carry[STAGE_NET].den_half, 1'b0};
    end_ctx <= carry[STAGE_NET].ctx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      end_valid  <= 1'b0;
    end else begin
      cand_valid <= alive[STAGE_NET];
      end_valid  <= last_slot[STAGE_NET];
    end
  end

endmodule
