// Interference monitor: raw-time histograms of 16 ns bins for the two shot sets of a window, fed
// with every valid event of every lane. The window rules run on the strobe of the lanes' second
// stage, the bin counters follow two stages later, and at a window's end the search tree takes the
// per-bin minima while the counters start the next window. The mean, the excess and the squared
// flag terms follow in four more stages, and the results latch at a fixed edge after the window's
// end, so windows that end at consecutive strobes are each reported in turn.
module kl_xc_monitor
  import kl_xc_pkg::*;
#(
    parameter int LANES = 16,
    parameter int BINS  = MON_BINS
) (
    input logic               clk,
    input logic               rst_n,
          kl_xc_cfg_if.mon    cfg,
          kl_xc_shot_if.mon   shot,
          kl_xc_sample_if.mon sample,
          kl_xc_mon_if.mon    result
);
  localparam int USED_W = MON_BIN_W + 1;
  localparam int K_SQUARE_W = 2 * MON_K_W;
  localparam int SQUARE_W = 2 * MON_CNT_W;
  localparam int ROOT_SHIFT = 2 * MON_K_FRAC;
  localparam int SCALED_W = K_SQUARE_W + MON_CNT_W;
  localparam int RECIP_HALF_W = MON_RECIP_W / 2;
  localparam int PRODUCT_W = MON_SUM_W + RECIP_HALF_W;
  localparam int MEAN_SUM_W = MON_SUM_W + MON_RECIP_W;
  localparam int QUARTER_SHIFT = 2;

  // Settings at the window's end, and what the window hands to the search
  typedef struct packed {
    logic [MON_K_W-1:0]      k;
    logic [MON_MIN_W-1:0]    min;
    logic [SPAN_W-1:0]       span;
    logic [MON_WINDOW_W-1:0] length;
  } settings_t;

  typedef struct packed {
    logic [K_SQUARE_W-1:0]   k_square;
    logic [MON_MIN_W-1:0]    min;
    logic [SPAN_W-1:0]       span;
    logic [MON_RECIP_W-1:0]  recip;
    logic [MON_WINDOW_W-1:0] length;
  } scaled_settings_t;

  typedef struct packed {
    logic [MON_TOTAL_W-1:0]  total_a;
    logic [MON_TOTAL_W-1:0]  total_b;
    logic [MON_WINDOW_W-1:0] shots_a;
    logic [MON_WINDOW_W-1:0] shots_b;
    logic                    undecided;
    logic [K_SQUARE_W-1:0]   k_square;
    logic [MON_MIN_W-1:0]    min;
    logic [MON_RECIP_W-1:0]  recip;
  } window_t;

  // Fields that go to the latches unchanged
  typedef struct packed {
    logic [MON_CNT_W-1:0]    peak;
    logic [MON_BIN_W-1:0]    bin;
    logic [MON_TOTAL_W-1:0]  total_a;
    logic [MON_TOTAL_W-1:0]  total_b;
    logic [MON_WINDOW_W-1:0] shots_a;
    logic [MON_WINDOW_W-1:0] shots_b;
    logic                    undecided;
  } outcome_t;

  function automatic logic [USED_W-1:0] bins_used(input logic [SPAN_W-1:0] span);
    return (mon_bins_used(span) > USED_W'(BINS)) ? USED_W'(BINS) : mon_bins_used(span);
  endfunction

  // Window state
  logic                    open_q;
  logic [MON_WINDOW_W-1:0] shots_q;
  logic [MON_WINDOW_W-1:0] length_q;
  logic                    window_end;
  logic                    window_start;
  logic                    taking;

  // The strobe that would be shot WINDOW + 1 ends the window and opens the next one, and its own
  // events already count in the new window.
  assign window_end = cfg.mon_en_q && open_q && shot.strobe_s2 && (shots_q == length_q);
  assign window_start = cfg.mon_en_q && shot.strobe_s2 && (!open_q || (shots_q == length_q));
  assign taking = cfg.mon_en_q && (open_q || shot.strobe_s2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      shots_q  <= '0;
      length_q <= '0;
    end else if (!cfg.mon_en_q) begin
      open_q <= 1'b0;
    end else if (window_start) begin
      open_q   <= 1'b1;
      shots_q  <= MON_WINDOW_W'(1);
      length_q <= (cfg.mon_window == '0) ? MON_WINDOW_W'(1) : cfg.mon_window;
    end else if (open_q && shot.strobe_s2) begin
      shots_q <= shots_q + 1'b1;
    end
  end

  // Events that count: every valid event of a lane in a bin in use, while a window takes them
  logic [USED_W-1:0]                used_now;
  logic [ LANES-1:0][MON_BIN_W-1:0] lane_bin;
  logic [ LANES-1:0]                lane_hit;

  assign used_now = bins_used(cfg.span_q);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bin[lane] = sample.raw_time[lane][XC_TS_W-1-:MON_BIN_W];
      lane_hit[lane] = taking && sample.valid[lane] && ({1'b0, lane_bin[lane]} < used_now);
    end
  end

  // Capture stage
  logic      [LANES-1:0]                hit_q;
  logic      [LANES-1:0][MON_BIN_W-1:0] bin_q;
  logic                                 set_q;
  logic                                 start_q;
  logic                                 strobe_q;
  logic                                 end_q;
  settings_t                            end_settings_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q    <= '0;
      set_q    <= 1'b0;
      start_q  <= 1'b0;
      strobe_q <= 1'b0;
      end_q    <= 1'b0;
    end else begin
      hit_q    <= lane_hit;
      set_q    <= shot.set_s2;
      start_q  <= window_start;
      strobe_q <= taking && shot.strobe_s2;
      end_q    <= window_end;
    end
  end

  always_ff @(posedge clk) begin
    bin_q <= lane_bin;
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      end_settings_q <= '{k: cfg.mon_k, min: cfg.mon_min, span: cfg.span_q, length: length_q};
    end
  end

  // Bin counters
  logic                                   hist_end;
  logic [        BINS-1:0][MON_CNT_W-1:0] count_a;
  logic [        BINS-1:0][MON_CNT_W-1:0] count_b;
  logic [ MON_TOTAL_W-1:0]                total_a;
  logic [ MON_TOTAL_W-1:0]                total_b;
  logic [MON_WINDOW_W-1:0]                shots_a;
  logic [MON_WINDOW_W-1:0]                shots_b;

  kl_xc_mon_hist #(
      .LANES(LANES),
      .BINS (BINS)
  ) u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .hit_i    (hit_q),
      .bin_i    (bin_q),
      .set_i    (set_q),
      .start_i  (start_q),
      .strobe_i (strobe_q),
      .end_i    (end_q),
      .end_o    (hist_end),
      .count_a_o(count_a),
      .count_b_o(count_b),
      .total_a_o(total_a),
      .total_b_o(total_b),
      .shots_a_o(shots_a),
      .shots_b_o(shots_b)
  );

  // Settings beside the counter stage, with K squared
  scaled_settings_t scaled_q;

  always_ff @(posedge clk) begin
    if (end_q) begin
      scaled_q <= '{
          k_square: K_SQUARE_W'(end_settings_q.k) * K_SQUARE_W'(end_settings_q.k),
          min: end_settings_q.min,
          span: end_settings_q.span,
          recip: mon_recip(end_settings_q.span),
          length: end_settings_q.length
      };
    end
  end

  // Search over the minima
  // A window is undecided when either set has fewer than a quarter of its shots.
  window_t                    window;
  window_t                    searched;
  logic                       search_done;
  logic    [   MON_CNT_W-1:0] peak;
  logic    [   MON_BIN_W-1:0] peak_bin;
  logic    [   MON_SUM_W-1:0] sum;
  logic    [MON_WINDOW_W-1:0] fewest_shots;
  logic                       undecided;

  assign fewest_shots = (shots_b < shots_a) ? shots_b : shots_a;
  assign undecided = {fewest_shots, QUARTER_SHIFT'(0)}
      < (MON_WINDOW_W + QUARTER_SHIFT)'(scaled_q.length);

  assign window = '{
          total_a: total_a,
          total_b: total_b,
          shots_a: shots_a,
          shots_b: shots_b,
          undecided: undecided,
          k_square: scaled_q.k_square,
          min: scaled_q.min,
          recip: scaled_q.recip
      };

  kl_xc_mon_search #(
      .BINS     (BINS),
      .PAYLOAD_W($bits(window_t))
  ) u_search (
      .clk        (clk),
      .rst_n      (rst_n),
      .capture_i  (hist_end),
      .bins_used_i(bins_used(scaled_q.span)),
      .count_a_i  (count_a),
      .count_b_i  (count_b),
      .payload_i  (window),
      .done_o     (search_done),
      .peak_o     (peak),
      .bin_o      (peak_bin),
      .sum_o      (sum),
      .payload_o  (searched)
  );

  // Mean: the sum times the reciprocal of the bin count, in two half products
  logic     [MON_RECIP_W-1:0] recip;
  logic                       product_valid_q;
  logic     [  PRODUCT_W-1:0] product_low_q;
  logic     [  PRODUCT_W-1:0] product_high_q;
  outcome_t                   product_outcome_q;
  logic     [ K_SQUARE_W-1:0] product_k_square_q;
  logic     [  MON_MIN_W-1:0] product_min_q;

  assign recip = searched.recip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= search_done;
    end
  end

  always_ff @(posedge clk) begin
    if (search_done) begin
      product_low_q <= sum * PRODUCT_W'(recip[RECIP_HALF_W-1:0]);
      product_high_q <= sum * PRODUCT_W'(recip[MON_RECIP_W-1:RECIP_HALF_W]);
      product_outcome_q <= '{
          peak: peak,
          bin: peak_bin,
          total_a: searched.total_a,
          total_b: searched.total_b,
          shots_a: searched.shots_a,
          shots_b: searched.shots_b,
          undecided: searched.undecided
      };
      product_k_square_q <= searched.k_square;
      product_min_q <= searched.min;
    end
  end

  logic     [MEAN_SUM_W-1:0] mean_sum;
  logic                      mean_valid_q;
  logic     [ MON_CNT_W-1:0] mean_q;
  outcome_t                  mean_outcome_q;
  logic     [K_SQUARE_W-1:0] mean_k_square_q;
  logic     [ MON_MIN_W-1:0] mean_min_q;

  assign mean_sum = MEAN_SUM_W'(product_low_q) + (MEAN_SUM_W'(product_high_q) << RECIP_HALF_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_valid_q <= 1'b0;
    end else begin
      mean_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      mean_q          <= mean_sum[MON_RECIP_SHIFT+:MON_CNT_W];
      mean_outcome_q  <= product_outcome_q;
      mean_k_square_q <= product_k_square_q;
      mean_min_q      <= product_min_q;
    end
  end

  // Excess and the scaled mean
  logic                     excess_valid_q;
  logic     [MON_CNT_W-1:0] excess_q;
  logic     [ SCALED_W-1:0] excess_scaled_q;
  logic     [MON_CNT_W-1:0] excess_mean_q;
  outcome_t                 excess_outcome_q;
  logic     [MON_MIN_W-1:0] excess_min_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excess_valid_q <= 1'b0;
    end else begin
      excess_valid_q <= mean_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_valid_q) begin
      excess_q <= (mean_outcome_q.peak > mean_q) ? mean_outcome_q.peak - mean_q : '0;
      excess_scaled_q <= SCALED_W'(mean_k_square_q) * SCALED_W'(mean_q);
      excess_mean_q <= mean_q;
      excess_outcome_q <= mean_outcome_q;
      excess_min_q <= mean_min_q;
    end
  end

  // Squared excess and the minimum test
  logic                     square_valid_q;
  logic     [ SQUARE_W-1:0] square_q;
  logic                     over_min_q;
  logic     [ SCALED_W-1:0] square_scaled_q;
  logic     [MON_CNT_W-1:0] square_excess_q;
  logic     [MON_CNT_W-1:0] square_mean_q;
  outcome_t                 square_outcome_q;
  logic                     root_pass;
  logic                     flag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= excess_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (excess_valid_q) begin
      square_q         <= excess_q * excess_q;
      over_min_q       <= excess_q > excess_min_q;
      square_scaled_q  <= excess_scaled_q;
      square_excess_q  <= excess_q;
      square_mean_q    <= excess_mean_q;
      square_outcome_q <= excess_outcome_q;
    end
  end

  // K is UQ4.4, so K squared carries eight fraction bits that the squared excess gains here
  assign root_pass = {square_q, ROOT_SHIFT'(0)} > (SQUARE_W + ROOT_SHIFT)'(square_scaled_q);
  assign flag = !square_outcome_q.undecided && over_min_q && root_pass;

  // Latches
  assign result.window_done = square_valid_q;
  assign result.flag_now = square_valid_q && flag;
  assign result.undecided_now = square_valid_q && square_outcome_q.undecided;
  assign result.window_open = open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.peak      <= '0;
      result.peak_bin  <= '0;
      result.mean      <= '0;
      result.excess    <= '0;
      result.total_a   <= '0;
      result.total_b   <= '0;
      result.shots_a   <= '0;
      result.shots_b   <= '0;
      result.flag      <= 1'b0;
      result.undecided <= 1'b0;
    end else if (square_valid_q) begin
      result.peak      <= square_outcome_q.peak;
      result.peak_bin  <= square_outcome_q.bin;
      result.mean      <= square_mean_q;
      result.excess    <= square_excess_q;
      result.total_a   <= square_outcome_q.total_a;
      result.total_b   <= square_outcome_q.total_b;
      result.shots_a   <= square_outcome_q.shots_a;
      result.shots_b   <= square_outcome_q.shots_b;
      result.flag      <= flag;
      result.undecided <= square_outcome_q.undecided;
    end
  end

  // The fraction bits of the mean, and its top bits, which stay zero
  logic unused_mean;
  assign unused_mean = ^{
    mean_sum[MON_RECIP_SHIFT-1:0], mean_sum[MEAN_SUM_W-1:MON_RECIP_SHIFT+MON_CNT_W]
  };

endmodule
