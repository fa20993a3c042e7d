// Assertions on the correlator's interference monitor, bound into kl_xc_monitor.
// We keep our own window, counters and totals from the monitor's inputs, written from the
// interface specification, and work out each window's results with a plain search and a divide.
module kl_xc_mon_chk
  import kl_xc_pkg::*;
#(
    parameter int LANES = 16,
    parameter int BINS  = MON_BINS
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   strobe,
    input logic                                   set,
    input logic                                   mon_en,
    input logic [      SPAN_W-1:0]                span,
    input logic [MON_WINDOW_W-1:0]                window,
    input logic [     MON_K_W-1:0]                k,
    input logic [   MON_MIN_W-1:0]                min,
    input logic [       LANES-1:0]                valid,
    input logic [       LANES-1:0][  XC_TS_W-1:0] raw_time,
    input logic [        BINS-1:0][MON_CNT_W-1:0] count_a,
    input logic [        BINS-1:0][MON_CNT_W-1:0] count_b,
    input logic [ MON_TOTAL_W-1:0]                total_a,
    input logic [ MON_TOTAL_W-1:0]                total_b,
    input logic                                   window_open,
    input logic                                   window_done,
    input logic                                   flag_now,
    input logic                                   undecided_now,
    input logic [   MON_CNT_W-1:0]                peak,
    input logic [   MON_BIN_W-1:0]                peak_bin,
    input logic [   MON_CNT_W-1:0]                mean,
    input logic [   MON_CNT_W-1:0]                excess,
    input logic [ MON_TOTAL_W-1:0]                total_a_latch,
    input logic [ MON_TOTAL_W-1:0]                total_b_latch,
    input logic [MON_WINDOW_W-1:0]                shots_a_latch,
    input logic [MON_WINDOW_W-1:0]                shots_b_latch,
    input logic                                   flag,
    input logic                                   undecided
);
  // Counters trail the monitor edge by two edges, the latches by eleven
  localparam int COUNT_EDGES = 2;
  localparam int RESULT_EDGES = MON_LATCH_EDGES - 2 - COUNT_EDGES;
  localparam int LANE_COUNT_W = $clog2(LANES + 1);
  localparam logic [MON_CNT_W-1:0] CNT_MAX = '1;
  localparam logic [MON_TOTAL_W-1:0] TOTAL_MAX = '1;

  typedef struct packed {
    logic                    valid;
    logic [MON_CNT_W-1:0]    peak;
    logic [MON_BIN_W-1:0]    bin;
    logic [MON_CNT_W-1:0]    mean;
    logic [MON_CNT_W-1:0]    excess;
    logic [MON_TOTAL_W-1:0]  total_a;
    logic [MON_TOTAL_W-1:0]  total_b;
    logic [MON_WINDOW_W-1:0] shots_a;
    logic [MON_WINDOW_W-1:0] shots_b;
    logic                    flag;
    logic                    undecided;
  } expected_t;

  typedef struct packed {
    logic                    start;
    logic                    finish;
    logic                    set;
    logic                    strobe;
    logic [MON_K_W-1:0]      k;
    logic [MON_MIN_W-1:0]    min;
    logic [SPAN_W-1:0]       span;
    logic [MON_WINDOW_W-1:0] length;
  } mark_t;

  // Own window
  logic                    model_open;
  logic [MON_WINDOW_W-1:0] model_shots;
  logic [MON_WINDOW_W-1:0] model_length;
  logic                    model_end;
  logic                    model_start;
  logic                    model_taking;

  assign model_end = mon_en && model_open && strobe && (model_shots == model_length);
  assign model_start = mon_en && strobe && (!model_open || (model_shots == model_length));
  assign model_taking = mon_en && (model_open || strobe);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_open <= 1'b0;
    end else if (!mon_en) begin
      model_open <= 1'b0;
    end else if (model_start) begin
      model_open   <= 1'b1;
      model_shots  <= 1;
      model_length <= (window == '0) ? 1 : window;
    end else if (model_open && strobe) begin
      model_shots <= model_shots + 1'b1;
    end
  end

  // Events that count at this edge, per bin
  int unsigned bins_in_use;
  int unsigned lanes_in_bin[BINS];
  int unsigned events_now;

  always_comb begin
    bins_in_use = 128 + (((1 << span_clamp(span)) + 15) / 16);
    if (bins_in_use > BINS) bins_in_use = BINS;
    events_now = 0;
    for (int bin = 0; bin < BINS; bin++) lanes_in_bin[bin] = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (model_taking && valid[lane] && ((raw_time[lane] >> 7) < bins_in_use)) begin
        lanes_in_bin[raw_time[lane]>>7]++;
        events_now++;
      end
    end
  end

  // Own counters, two edges behind like the monitor's
  mark_t       mark_line     [COUNT_EDGES];
  int unsigned add_line      [COUNT_EDGES] [BINS];
  int unsigned event_line    [COUNT_EDGES];
  int unsigned model_a       [       BINS];
  int unsigned model_b       [       BINS];
  int unsigned model_total_a;
  int unsigned model_total_b;
  int unsigned model_shots_a;
  int unsigned model_shots_b;
  logic        model_filled;
  mark_t       mark;

  assign mark = mark_line[COUNT_EDGES-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < COUNT_EDGES; stage++) begin
        mark_line[stage]  <= '0;
        event_line[stage] <= 0;
      end
      model_filled <= 1'b0;
    end else begin
      mark_line[0] <= '{
          start: model_start,
          finish: model_end,
          set: set,
          strobe: model_taking && strobe,
          k: k,
          min: min,
          span: span,
          length: model_length
      };
      event_line[0] <= events_now;
      add_line[0] <= lanes_in_bin;
      for (int stage = 1; stage < COUNT_EDGES; stage++) begin
        mark_line[stage]  <= mark_line[stage-1];
        event_line[stage] <= event_line[stage-1];
        add_line[stage]   <= add_line[stage-1];
      end
      if (mark.start) begin
        model_filled <= 1'b1;
      end
      for (int bin = 0; bin < BINS; bin++) begin
        model_a[bin] <= ((mark.start ? 0 : model_a[bin]) + (mark.set ? 0 : add_line[COUNT_EDGES-1][bin]));
        model_b[bin] <= ((mark.start ? 0 : model_b[bin]) + (mark.set ? add_line[COUNT_EDGES-1][bin] : 0));
        if (!mark.start && !mark.set && (model_a[bin] + add_line[COUNT_EDGES-1][bin] > CNT_MAX)) begin
          model_a[bin] <= CNT_MAX;
        end
        if (!mark.start && mark.set && (model_b[bin] + add_line[COUNT_EDGES-1][bin] > CNT_MAX)) begin
          model_b[bin] <= CNT_MAX;
        end
      end
      model_total_a <= (mark.start ? 0 : model_total_a) + (mark.set ? 0 : event_line[COUNT_EDGES-1]);
      model_total_b <= (mark.start ? 0 : model_total_b) + (mark.set ? event_line[COUNT_EDGES-1] : 0);
      model_shots_a <= (mark.start ? 0 : model_shots_a) + int'(mark.strobe && !mark.set);
      model_shots_b <= (mark.start ? 0 : model_shots_b) + int'(mark.strobe && mark.set);
    end
  end

  // Own results of the window in the counters now
  expected_t expected_now;
  int unsigned minimum;
  int unsigned sum;
  int unsigned end_bins;
  longint unsigned k_square_mean;
  longint unsigned excess_square;

  always_comb begin
    expected_now = '0;
    end_bins = 128 + (((1 << span_clamp(mark.span)) + 15) / 16);
    if (end_bins > BINS) end_bins = BINS;
    sum = 0;
    for (int bin = 0; bin < int'(end_bins); bin++) begin
      minimum = (model_a[bin] < model_b[bin]) ? model_a[bin] : model_b[bin];
      sum += minimum;
      if (minimum > expected_now.peak) begin
        expected_now.peak = MON_CNT_W'(minimum);
        expected_now.bin  = MON_BIN_W'(bin);
      end
    end
    expected_now.valid = mark.finish;
    expected_now.mean = MON_CNT_W'(sum / (128 + (((1 << span_clamp(mark.span)) + 15) / 16)));
    expected_now.excess = (expected_now.peak > expected_now.mean) ?
        expected_now.peak - expected_now.mean : '0;
    expected_now.total_a = (model_total_a > TOTAL_MAX) ? TOTAL_MAX : MON_TOTAL_W'(model_total_a);
    expected_now.total_b = (model_total_b > TOTAL_MAX) ? TOTAL_MAX : MON_TOTAL_W'(model_total_b);
    expected_now.shots_a = MON_WINDOW_W'(model_shots_a);
    expected_now.shots_b = MON_WINDOW_W'(model_shots_b);
    expected_now.undecided = 4 * ((model_shots_a < model_shots_b) ? model_shots_a : model_shots_b)
        < int'(mark.length);
    k_square_mean = longint'(mark.k) * longint'(mark.k) * longint'(expected_now.mean);
    excess_square = 256 * longint'(expected_now.excess) * longint'(expected_now.excess);
    expected_now.flag = !expected_now.undecided && (expected_now.excess > mark.min)
        && (excess_square > k_square_mean);
  end

  // Results on their way to the latches
  expected_t result_line [RESULT_EDGES];
  expected_t result_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RESULT_EDGES; stage++) result_line[stage] <= '0;
    end else begin
      result_line[0] <= expected_now;
      for (int stage = 1; stage < RESULT_EDGES; stage++) result_line[stage] <= result_line[stage-1];
    end
  end

  logic      counters_match;
  expected_t latched;

  assign latched = '{
          valid: 1'b1,
          peak: peak,
          bin: peak_bin,
          mean: mean,
          excess: excess,
          total_a: total_a_latch,
          total_b: total_b_latch,
          shots_a: shots_a_latch,
          shots_b: shots_b_latch,
          flag: flag,
          undecided: undecided
      };


  always_comb begin
    counters_match = 1'b1;
    for (int bin = 0; bin < BINS; bin++) begin
      if ((count_a[bin] != MON_CNT_W'(model_a[bin])) || (count_b[bin] != MON_CNT_W'(model_b[bin])))
      begin
        counters_match = 1'b0;
      end
    end
  end

  // Window state
  a_window_open :
  assert property (@(posedge clk) disable iff (!rst_n) window_open == model_open);

  // Counters and totals: every counted event lands in its own set, once, in the window of its shot
  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) model_filled |-> counters_match);
  a_totals :
  assert property (@(posedge clk) disable iff (!rst_n) model_filled |->
      (total_a == expected_now.total_a) && (total_b == expected_now.total_b));

  // One result per window end, at the fixed edge, and latches that move only then
  assign result_last = result_line[RESULT_EDGES-1];

  a_done_per_end :
  assert property (@(posedge clk) disable iff (!rst_n) window_done == result_last.valid);
  a_flag_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) (flag_now || undecided_now) |-> window_done);
  a_results :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |=> latched == $past(
      result_last
  ));
  a_latches_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !window_done |=> $stable(
      {
        peak,
        peak_bin,
        mean,
        excess,
        total_a_latch,
        total_b_latch,
        shots_a_latch,
        shots_b_latch,
        flag,
        undecided
      }
  ));
  a_flag_now :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |=> (flag == $past(
      flag_now
  )) && (undecided == $past(
      undecided_now
  )));
  a_latch_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (excess <= peak) && (!flag || !undecided) && (!flag || (excess > '0)));

endmodule
