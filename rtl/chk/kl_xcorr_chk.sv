// Assertions of the correlator at its ports, bound into kl_xcorr
module kl_xcorr_chk
  import kl_xc_pkg::*;
#(
    parameter int LANES        = XC_LANES,
    parameter int CODE_ENTRIES = kl_xc_pkg::CODE_ENTRIES
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [               LANES-1:0]              tdc_valid_i,
    input logic [       LANES*XC_TS_W-1:0]              tdc_time_i,
    input logic [               LANES-1:0]              tdc_parity_i,
    input logic                                         shot_strobe_i,
    input logic [             XC_ID_W-1:0]              shot_id_i,
    input logic [               LANES-1:0]              evt_valid_o,
    input logic [       LANES*XC_TS_W-1:0]              evt_time_o,
    input logic [               LANES-1:0]              evt_parity_o,
    input logic                                         shot_strobe_o,
    input logic [             XC_ID_W-1:0]              shot_id_o,
    input logic [             DELAY_W-1:0]              code_delay_o,
    input logic [           XC_DATA_W-1:0]              prdata_o,
    input logic                                         pready_o,
    input logic                                         pslverr_o,
    input logic                                         irq_o,
    input logic [               LANES-1:0]              stat_fwd,
    input logic [               LANES-1:0]              stat_early,
    input logic                                         stat_shot,
    input logic                                         strobe_s2,
    input logic                                         code_en_q,
    input logic                                         code_en_d,
    input logic [              SPAN_W-1:0]              span_q,
    input logic [              SPAN_W-1:0]              span_d,
    input logic                                         seq_clear,
    input logic                                         table_we,
    input logic [$clog2(CODE_ENTRIES)-1:0]              table_waddr,
    input logic [             DELAY_W-1:0]              table_wdata,
    input logic [$clog2(CODE_ENTRIES)-1:0]              seq_index,
    input logic [        CODE_ENTRIES-1:0][DELAY_W-1:0] code_table,
    input logic                                         mon_en_q,
    input logic [        MON_WINDOW_W-1:0]              mon_window,
    input logic                                         window_done,
    input logic [         MON_TOTAL_W-1:0]              mon_total_a,
    input logic [         MON_TOTAL_W-1:0]              mon_total_b
);

  localparam int IndexW = $clog2(CODE_ENTRIES);

  logic [CODE_ENTRIES-1:0][DELAY_W-1:0] table_q;
  logic [      IndexW-1:0]              index_q;
  logic [     DELAY_W-1:0]              shot_delay_q;
  logic [     XC_ID_W-1:0]              shots_in_q;
  logic [     XC_ID_W-1:0]              shots_out_q;

  logic [       LANES-1:0][XC_TS_W-1:0] time_in;
  logic [       LANES-1:0][XC_TS_W-1:0] time_out;
  logic [       LANES-1:0]              parity_error;
  logic [       LANES-1:0]              event_in;
  logic [       LANES-1:0]              clean_in;
  logic [       LANES-1:0]              error_in;
  logic [     DELAY_W-1:0]              event_delay;
  logic [     XC_TS_W-1:0]              event_offset;
  logic [     XC_ID_W-1:0]              shot_in;
  logic [     XC_ID_W-1:0]              shot_out;
  logic [     DELAY_W-1:0]              span_mask;
  logic [     DELAY_W-1:0]              next_delay;
  logic                                 quiet;
  logic                                 outputs_low;

  // Our copy of the code state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_q <= '0;
      index_q <= '0;
    end else begin
      if (table_we) begin
        table_q[table_waddr] <= table_wdata;
      end
      if (seq_clear) begin
        index_q <= '0;
      end else if (shot_strobe_i && code_en_q) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign span_mask  = ~({DELAY_W{1'b1}} << span_clamp(span_q));
  assign next_delay = code_en_q ? (table_q[index_q] & span_mask) : '0;

  // Delay that the events sampled at this edge must lose
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shot_delay_q <= '0;
    end else if (shot_strobe_i) begin
      shot_delay_q <= code_delay_o;
    end
  end

  assign event_delay  = shot_strobe_i ? code_delay_o : shot_delay_q;
  assign event_offset = XC_TS_W'(event_delay) << DELAY_SHIFT;

  // Shot numbers at the input and at the output, counting the strobe of this edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shots_in_q  <= '0;
      shots_out_q <= '0;
    end else begin
      shots_in_q  <= shot_in;
      shots_out_q <= shot_out;
    end
  end

  assign shot_in  = shots_in_q + XC_ID_W'(shot_strobe_i);
  assign shot_out = shots_out_q + XC_ID_W'(shot_strobe_o);

  // Lanes
  for (genvar l = 0; l < LANES; l++) begin : g_unpack
    assign time_in[l] = tdc_time_i[l*XC_TS_W+:XC_TS_W];
    assign time_out[l] = evt_time_o[l*XC_TS_W+:XC_TS_W];
    assign parity_error[l] = ^{tdc_parity_i[l], time_in[l]};
  end

  assign event_in = rst_n ? tdc_valid_i : '0;
  assign clean_in = event_in & ~parity_error;
  assign error_in = event_in & parity_error;

  assign quiet = (evt_valid_o == '0) && !shot_strobe_o;
  assign outputs_low = quiet && (evt_time_o == '0) && (evt_parity_o == '0) && (shot_id_o == '0)
      && (code_delay_o == '0) && (prdata_o == '0) && !pready_o && !pslverr_o && !irq_o;

  // Reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> outputs_low);

  a_reset_flush :
  assert property (@(posedge clk) !rst_n |=> quiet [* XC_LATENCY]);

  a_reset_uncounted :
  assert property (@(posedge clk) !rst_n |=> (stat_fwd == '0) && (stat_early == '0) && !stat_shot);

  // Strobe and shot ID, three edges like the events
  a_strobe_latency :
  assert property (@(posedge clk) rst_n [* XC_LATENCY] |=> (shot_strobe_o == $past(
      shot_strobe_i, XC_LATENCY
  )) && (shot_id_o == $past(
      shot_id_i, XC_LATENCY
  )));

  a_strobe_counted :
  assert property (@(posedge clk) rst_n [* XC_LATENCY] |-> (stat_shot == $past(
      shot_strobe_i, XC_LATENCY - 1
  )) && (strobe_s2 == stat_shot));

  for (genvar l = 0; l < LANES; l++) begin : g_lane

    // Every event leaves once, forwarded or counted early
    a_event_leaves :
    assert property (@(posedge clk) event_in[l] ##1 rst_n [*XC_LATENCY - 1] |->
        (stat_fwd[l] != stat_early[l]) ##1 (evt_valid_o[l] == $past(
        stat_fwd[l]
    )));

    // An event offered during reset is not taken
    a_no_event :
    assert property (@(posedge clk) !event_in[l] ##1 rst_n [*XC_LATENCY - 1] |->
        !stat_fwd[l] && !stat_early[l] ##1 !evt_valid_o[l]);

    // Early drops are the events before our pulse
    a_early_rule :
    assert property (@(posedge clk) clean_in[l] ##1 rst_n [*XC_LATENCY - 1]
        |-> stat_early[l] == ($past(
        time_in[l], XC_LATENCY - 1
    ) < $past(
        event_offset, XC_LATENCY - 1
    )));

    // Parity errors pass untouched
    a_parity_error_passes :
    assert property (@(posedge clk) error_in[l] ##1 rst_n [*XC_LATENCY - 1]
        |=> evt_valid_o[l] && (time_out[l] == $past(
        time_in[l], XC_LATENCY
    )) && (evt_parity_o[l] == $past(
        tdc_parity_i[l], XC_LATENCY
    )));

    // Forwarded events lose their shot's delay and carry even parity
    a_dehop :
    assert property (@(posedge clk) clean_in[l] ##1 rst_n [*XC_LATENCY - 1]
        ##1 evt_valid_o[l] |-> (($past(
        time_in[l], XC_LATENCY
    ) - time_out[l]) == $past(
        event_offset, XC_LATENCY
    )) && !(^{evt_parity_o[l], time_out[l]}));

    // A forwarded event follows the same strobe at the output as at the input
    a_event_shot :
    assert property (@(posedge clk) event_in[l] ##1 rst_n [*XC_LATENCY - 1] ##1
        evt_valid_o[l] |-> shot_out == $past(
        shot_in, XC_LATENCY
    ));

    // Idle lanes drive zero
    a_idle_lane :
    assert property (@(posedge clk) rst_n |=> evt_valid_o[l] || ((time_out[l] ==
        '0) && !evt_parity_o[l]));
  end

  // Code port
  a_ctrl_next :
  assert property (@(posedge clk) rst_n |=> (code_en_q == $past(
      code_en_d
  )) && (span_q == $past(
      span_d
  )));

  a_code_state :
  assert property (@(posedge clk) rst_n |=> (seq_index == index_q) && (code_table == table_q));

  a_code_delay :
  assert property (@(posedge clk) rst_n |=> code_delay_o == next_delay);

  a_code_off :
  assert property (@(posedge clk) rst_n |=> code_en_q || (code_delay_o == '0));

  // Monitor: the set totals of every window, counted from the input ports
  localparam int MON_INPUT_EDGES = 2;
  localparam int MON_RESULT_EDGES = MON_LATCH_EDGES - MON_INPUT_EDGES;
  localparam logic [MON_TOTAL_W-1:0] MON_TOTAL_MAX = '1;

  typedef struct packed {
    logic                   valid;
    logic [MON_TOTAL_W-1:0] total_a;
    logic [MON_TOTAL_W-1:0] total_b;
  } mon_totals_t;

  logic                                                        shot_set_q;
  logic                                                        strobe_set;
  logic                                                        event_set;
  logic        [MON_INPUT_EDGES-1:0][LANES-1:0]                mon_event_q;
  logic        [MON_INPUT_EDGES-1:0][LANES-1:0][MON_BIN_W-1:0] mon_bin_q;
  logic        [MON_INPUT_EDGES-1:0]                           mon_set_q;
  logic        [MON_INPUT_EDGES-1:0]                           mon_strobe_q;
  logic                                                        mon_strobe;
  logic                                                        mon_open_q;
  logic        [   MON_WINDOW_W-1:0]                           mon_shots_q;
  logic        [   MON_WINDOW_W-1:0]                           mon_length_q;
  logic                                                        mon_end;
  logic                                                        mon_start;
  logic                                                        mon_taking;
  int unsigned                                                 mon_bins;
  int unsigned                                                 mon_counted;
  logic        [    MON_TOTAL_W-1:0]                           mon_sum_a_q;
  logic        [    MON_TOTAL_W-1:0]                           mon_sum_b_q;
  mon_totals_t                                                 mon_line_q   [MON_RESULT_EDGES];
  mon_totals_t                                                 mon_last;

  function automatic logic [MON_TOTAL_W-1:0] mon_add(input logic [MON_TOTAL_W-1:0] total,
                                                     input int unsigned add);
    return (32'(total) + add > 32'(MON_TOTAL_MAX)) ? MON_TOTAL_MAX : MON_TOTAL_W'(32'(total) + add);
  endfunction

  // The set is the top bit of the fired delay within the span that masked it
  assign strobe_set = (span_clamp(span_q) != '0) && code_delay_o[span_clamp(span_q)-1'b1];
  assign event_set  = shot_strobe_i ? strobe_set : shot_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shot_set_q   <= 1'b0;
      mon_event_q  <= '0;
      mon_set_q    <= '0;
      mon_strobe_q <= '0;
    end else begin
      if (shot_strobe_i) begin
        shot_set_q <= strobe_set;
      end
      mon_event_q[0]  <= event_in;
      mon_set_q[0]    <= event_set;
      mon_strobe_q[0] <= shot_strobe_i;
      for (int stage = 1; stage < MON_INPUT_EDGES; stage++) begin
        mon_event_q[stage]  <= mon_event_q[stage-1];
        mon_set_q[stage]    <= mon_set_q[stage-1];
        mon_strobe_q[stage] <= mon_strobe_q[stage-1];
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      mon_bin_q[0][lane] <= time_in[lane][XC_TS_W-1-:MON_BIN_W];
    end
    for (int stage = 1; stage < MON_INPUT_EDGES; stage++) begin
      mon_bin_q[stage] <= mon_bin_q[stage-1];
    end
  end

  // Own window at the monitor edge
  assign mon_strobe = mon_strobe_q[MON_INPUT_EDGES-1];
  assign mon_end = mon_en_q && mon_open_q && mon_strobe && (mon_shots_q == mon_length_q);
  assign mon_start = mon_en_q && mon_strobe && (!mon_open_q || (mon_shots_q == mon_length_q));
  assign mon_taking = mon_en_q && (mon_open_q || mon_strobe);

  always_comb begin
    mon_bins = 128 + (((1 << span_clamp(span_q)) + 15) / 16);
    mon_counted = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (mon_taking && mon_event_q[MON_INPUT_EDGES-1][lane]
          && (mon_bin_q[MON_INPUT_EDGES-1][lane] < mon_bins)) begin
        mon_counted++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mon_open_q <= 1'b0;
      for (int stage = 0; stage < MON_RESULT_EDGES; stage++) mon_line_q[stage] <= '0;
    end else begin
      if (!mon_en_q) begin
        mon_open_q <= 1'b0;
      end else if (mon_start) begin
        mon_open_q   <= 1'b1;
        mon_shots_q  <= 1;
        mon_length_q <= (mon_window == '0) ? 1 : mon_window;
      end else if (mon_open_q && mon_strobe) begin
        mon_shots_q <= mon_shots_q + 1'b1;
      end
      if (mon_start) begin
        mon_sum_a_q <= mon_add('0, mon_set_q[MON_INPUT_EDGES-1] ? 0 : mon_counted);
        mon_sum_b_q <= mon_add('0, mon_set_q[MON_INPUT_EDGES-1] ? mon_counted : 0);
      end else begin
        mon_sum_a_q <= mon_add(mon_sum_a_q, mon_set_q[MON_INPUT_EDGES-1] ? 0 : mon_counted);
        mon_sum_b_q <= mon_add(mon_sum_b_q, mon_set_q[MON_INPUT_EDGES-1] ? mon_counted : 0);
      end
      mon_line_q[0] <= '{valid: mon_end, total_a: mon_sum_a_q, total_b: mon_sum_b_q};
      for (int stage = 1; stage < MON_RESULT_EDGES; stage++) begin
        mon_line_q[stage] <= mon_line_q[stage-1];
      end
    end
  end

  // Every window is reported once, at its fixed edge, with the events of its own shots, none lost
  // or counted twice across its edges
  assign mon_last = mon_line_q[MON_RESULT_EDGES-1];

  a_mon_window_reported :
  assert property (@(posedge clk) disable iff (!rst_n) window_done == mon_last.valid);

  a_mon_set_totals :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |=> (mon_total_a == $past(
      mon_last.total_a
  )) && (mon_total_b == $past(
      mon_last.total_b
  )));

endmodule
