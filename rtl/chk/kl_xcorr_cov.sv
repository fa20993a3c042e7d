// Cover points of the correlator, bound into kl_xcorr
module kl_xcorr_cov
  import kl_xc_pkg::*;
#(
    parameter int LANES        = XC_LANES,
    parameter int CODE_ENTRIES = kl_xc_pkg::CODE_ENTRIES,
    parameter int MON_BINS     = kl_xc_pkg::MON_BINS,
    parameter int COUNTERS     = 2 * LANES + 3
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [               LANES-1:0]                tdc_valid_i,
    input logic                                           shot_strobe_i,
    input logic [               LANES-1:0]                evt_valid_o,
    input logic [       LANES*XC_TS_W-1:0]                evt_time_o,
    input logic [               LANES-1:0]                evt_parity_o,
    input logic [             DELAY_W-1:0]                code_delay_o,
    input logic                                           psel_i,
    input logic                                           penable_i,
    input logic [               LANES-1:0]                fwd,
    input logic [               LANES-1:0]                early,
    input logic                                           code_en_q,
    input logic                                           code_en_d,
    input logic [              SPAN_W-1:0]                span_q,
    input logic                                           ctrl_write,
    input logic                                           seq_clear,
    input logic                                           table_we,
    input logic [$clog2(CODE_ENTRIES)-1:0]                table_waddr,
    input logic [$clog2(CODE_ENTRIES)-1:0]                seq_index,
    input logic [               LANES-1:0]                mon_hit,
    input logic [               LANES-1:0][MON_BIN_W-1:0] mon_bin,
    input logic                                           mon_end,
    input logic [               LANES-1:0]                mon_lane_hit,
    input logic                                           mon_count_set,
    input logic                                           mon_count_start,
    input logic [            MON_BINS-1:0][MON_ADD_W-1:0] mon_add,
    input logic [            MON_BINS-1:0][MON_CNT_W-1:0] mon_count_a,
    input logic [            MON_BINS-1:0][MON_CNT_W-1:0] mon_count_b,
    input logic                                           mon_judged,
    input logic                                           mon_over_min,
    input logic                                           mon_root_pass,
    input logic                                           mon_cfg_write,
    input logic                                           window_open,
    input logic                                           window_done,
    input logic                                           flag_now,
    input logic                                           undecided_now,
    input logic                                           stat_clear,
    input logic [            COUNTERS-1:0]                count_add,
    input logic [            COUNTERS-1:0][ XC_CNT_W-1:0] count
);

  // No strobe for this many edges counts as the laser stopped. It is well above the shot period of
  // every running laser in the tests that pause it.
  localparam int STOPPED_EDGES = 128;
  localparam int GAP_W = $clog2(STOPPED_EDGES + 1);

  logic [        15:0] early_drop;
  logic [   LANES-1:0] odd_out;
  logic                one_bin;
  logic                bin_saturates;
  logic [ DELAY_W-1:0] span_mask;
  logic                coded_strobe;
  logic [   GAP_W-1:0] gap_q;
  logic [COUNTERS-1:0] reach;
  logic [COUNTERS-1:0] hold;

  assign early_drop   = 16'(early);
  assign span_mask    = ~({DELAY_W{1'b1}} << span_clamp(span_q));
  assign coded_strobe = shot_strobe_i && code_en_q;

  // Early drops, each lane on its own
  c_xc_early_drop_0 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[0]);
  c_xc_early_drop_1 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[1]);
  c_xc_early_drop_2 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[2]);
  c_xc_early_drop_3 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[3]);
  c_xc_early_drop_4 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[4]);
  c_xc_early_drop_5 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[5]);
  c_xc_early_drop_6 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[6]);
  c_xc_early_drop_7 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[7]);
  c_xc_early_drop_8 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[8]);
  c_xc_early_drop_9 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[9]);
  c_xc_early_drop_10 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[10]);
  c_xc_early_drop_11 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[11]);
  c_xc_early_drop_12 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[12]);
  c_xc_early_drop_13 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[13]);
  c_xc_early_drop_14 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[14]);
  c_xc_early_drop_15 :
  cover property (@(posedge clk) disable iff (!rst_n) early_drop[15]);

  // A forwarded event with odd parity passed a parity error untouched
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      odd_out[lane] = evt_valid_o[lane] && ^{evt_parity_o[lane], evt_time_o[lane*XC_TS_W+:XC_TS_W]};
    end
  end

  c_xc_parity_passed :
  cover property (@(posedge clk) disable iff (!rst_n) odd_out != '0);

  // Code sequence
  c_xc_delay_span_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      coded_strobe && (span_mask != '0) && (code_delay_o == span_mask));

  c_xc_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      coded_strobe && !seq_clear && (seq_index == '1));

  c_xc_code_on_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) shot_strobe_i && !code_en_q && code_en_d);

  c_xc_code_off_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) shot_strobe_i && code_en_q && !code_en_d);

  // Table writes at a strobe's edge: the entry on the port, and the one the strobe moves to
  c_xc_table_shown_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      coded_strobe && table_we && (table_waddr == seq_index));

  c_xc_table_next_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      coded_strobe && table_we && (table_waddr == seq_index + 1'b1));

  // Control write with the laser stopped
  always_ff @(posedge clk) begin
    if (!rst_n || shot_strobe_i) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(STOPPED_EDGES)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  c_xc_ctrl_laser_stopped :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && code_en_q && !shot_strobe_i && (gap_q == GAP_W'(STOPPED_EDGES)));

  // Monitor: every lane into one bin at one edge, and a bin driven past 4,095
  always_comb begin
    one_bin = &mon_hit;
    for (int lane = 1; lane < LANES; lane++) begin
      if (mon_bin[lane] != mon_bin[0]) begin
        one_bin = 1'b0;
      end
    end
    bin_saturates = 1'b0;
    for (int bin = 0; bin < MON_BINS; bin++) begin
      if (!mon_count_start && (mon_add[bin] != '0)
          && ((MON_CNT_W + 1)'(mon_count_set ? mon_count_b[bin] : mon_count_a[bin])
              + (MON_CNT_W + 1)'(mon_add[bin]) > (MON_CNT_W + 1)'({MON_CNT_W{1'b1}}))) begin
        bin_saturates = 1'b1;
      end
    end
  end

  c_xc_mon_all_lanes_one_bin :
  cover property (@(posedge clk) disable iff (!rst_n) one_bin);

  c_xc_mon_bin_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) bin_saturates);

  c_xc_mon_end_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) mon_end && (mon_lane_hit != '0));

  // Each flag term failing alone, in a decided window
  c_xc_mon_min_fails :
  cover property (@(posedge clk) disable iff (!rst_n)
      mon_judged && !undecided_now && !mon_over_min && mon_root_pass);

  c_xc_mon_root_fails :
  cover property (@(posedge clk) disable iff (!rst_n)
      mon_judged && !undecided_now && mon_over_min && !mon_root_pass);

  c_xc_mon_undecided :
  cover property (@(posedge clk) disable iff (!rst_n) undecided_now);

  c_xc_mon_flag :
  cover property (@(posedge clk) disable iff (!rst_n) flag_now);

  c_xc_mon_noflag :
  cover property (@(posedge clk) disable iff (!rst_n) window_done && !flag_now && !undecided_now);

  c_xc_mon_cfg_mid_window :
  cover property (@(posedge clk) disable iff (!rst_n) mon_cfg_write && window_open);

  // Counters: one reaching 65,535, and an increment held there
  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      reach[index] = count_add[index] && (count[index] == XC_CNT_MAX - 1'b1);
      hold[index]  = count_add[index] && (count[index] == XC_CNT_MAX);
    end
  end

  c_xc_count_saturate :
  cover property (@(posedge clk) disable iff (!rst_n) !stat_clear && (reach != '0));

  c_xc_count_hold :
  cover property (@(posedge clk) disable iff (!rst_n) !stat_clear && (hold != '0));

  // Reset, as sequences over two edges so that no register needs a start value
  c_xc_reset_mid_traffic :
  cover property (@(posedge clk)
      (rst_n && (shot_strobe_i || (tdc_valid_i != '0) || (evt_valid_o != '0))) ##1 !rst_n);

  c_xc_apb_first_setup :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && psel_i && !penable_i));

  c_xc_apb_first_access :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && psel_i && penable_i));

endmodule
