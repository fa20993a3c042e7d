// Formal harness of the correlator, at two lanes and four table entries unless overridden. Every
// input is free, the APB and the reset included, so coding, span, table and SEQ_CLEAR change at
// any edge. We carry each event through our own copy of the lane pipeline with its shot number and
// the code port value at its shot's strobe, and check that it leaves exactly once, keeps its shot
// and loses exactly that delay. With MONITOR set we also count each window's events per shot set
// from the inputs and check the set totals that the monitor latches for it.
module kl_xcorr_formal
  import kl_xc_pkg::*;
#(
    parameter  bit INVARIANTS   = 1'b1,
    parameter  int LANES        = 2,
    parameter  int CODE_ENTRIES = 4,
    parameter  bit MONITOR      = 1'b0,
    parameter  int MON_BINS     = 4,
    localparam int INDEX_W      = $clog2(CODE_ENTRIES)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        LANES-1:0] tdc_valid_i,
    input logic [LANES*XC_TS_W-1:0] tdc_time_i,
    input logic [        LANES-1:0] tdc_parity_i,
    input logic                     shot_strobe_i,
    input logic [      XC_ID_W-1:0] shot_id_i,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic [    XC_ADDR_W-1:0] paddr_i,
    input logic [    XC_DATA_W-1:0] pwdata_i,
    input logic [              3:0] pstrb_i,
    input logic [              2:0] pprot_i
);

  logic                                  started = 1'b0;

  // Correlator ports
  logic [        LANES-1:0]              evt_valid_o;
  logic [LANES*XC_TS_W-1:0]              evt_time_o;
  logic [        LANES-1:0]              evt_parity_o;
  logic                                  shot_strobe_o;
  logic [      XC_ID_W-1:0]              shot_id_o;
  logic [      DELAY_W-1:0]              code_delay_o;
  logic [    XC_DATA_W-1:0]              prdata_o;
  logic                                  pready_o;
  logic                                  pslverr_o;
  logic                                  irq_o;

  // Shots at the input and the output
  logic [      XC_ID_W-1:0]              shots_in_q;
  logic [      XC_ID_W-1:0]              shots_out_q;
  logic [      XC_ID_W-1:0]              shot_in;
  logic [      XC_ID_W-1:0]              shot_out;
  logic [      DELAY_W-1:0]              shot_delay_q;
  logic [      DELAY_W-1:0]              event_delay;

  // Our lane pipelines: taken at the input edge, judged at the next, out after the third
  logic [        LANES-1:0]              taken_valid_q;
  logic [        LANES-1:0][XC_TS_W-1:0] taken_time_q;
  logic [        LANES-1:0]              taken_parity_q;
  logic [        LANES-1:0][XC_ID_W-1:0] taken_shot_q;
  logic [        LANES-1:0][DELAY_W-1:0] taken_delay_q;
  logic [        LANES-1:0]              judged_valid_q;
  logic [        LANES-1:0]              judged_error_q;
  logic [        LANES-1:0]              judged_early_q;
  logic [        LANES-1:0][XC_TS_W-1:0] judged_time_q;
  logic [        LANES-1:0]              judged_parity_q;
  logic [        LANES-1:0][XC_ID_W-1:0] judged_shot_q;
  logic [        LANES-1:0][DELAY_W-1:0] judged_delay_q;
  logic [        LANES-1:0]              out_present_q;
  logic [        LANES-1:0]              counted_fwd_q;
  logic [        LANES-1:0]              forwarded;
  logic [        LANES-1:0]              out_error_q;
  logic [        LANES-1:0][XC_TS_W-1:0] out_time_q;
  logic [        LANES-1:0]              out_parity_q;
  logic [        LANES-1:0][XC_ID_W-1:0] out_shot_q;
  logic [        LANES-1:0][DELAY_W-1:0] out_delay_q;

  logic [        LANES-1:0][XC_TS_W-1:0] time_in;
  logic [        LANES-1:0][XC_TS_W-1:0] time_out;
  logic [        LANES-1:0][XC_TS_W-1:0] offset;
  logic [        LANES-1:0]              parity_error;
  logic [        LANES-1:0]              early;
  logic [        LANES-1:0][XC_TS_W-1:0] dehop_time;

  // Our code state
  logic [ CODE_ENTRIES-1:0][DELAY_W-1:0] table_q;
  logic [      INDEX_W-1:0]              index_q;
  logic [      DELAY_W-1:0]              span_mask;
  logic [      DELAY_W-1:0]              next_delay;
  logic                                  index_wraps;

  // Correlator internals
  logic [        LANES-1:0]              stat_fwd;
  logic [        LANES-1:0]              stat_early;
  logic                                  code_en_q;
  logic [       SPAN_W-1:0]              span_q;
  logic                                  seq_clear;
  logic                                  table_we;
  logic [      INDEX_W-1:0]              table_waddr;
  logic [      DELAY_W-1:0]              table_wdata;
  logic [        LANES-1:0]              lane_valid_q;
  logic [        LANES-1:0][XC_TS_W-1:0] lane_time_q;
  logic [        LANES-1:0]              lane_parity_q;
  logic [        LANES-1:0]              lane_event_q;
  logic [        LANES-1:0]              lane_early_q;
  logic [        LANES-1:0]              lane_error_q;
  logic [        LANES-1:0][XC_TS_W-1:0] lane_raw_time_q;
  logic [        LANES-1:0]              lane_raw_parity_q;
  logic [        LANES-1:0][XC_TS_W-1:0] lane_dehop_time_q;
  logic [              2:0]              strobe_stages;

  kl_xcorr #(
      .LANES       (LANES),
      .CODE_ENTRIES(CODE_ENTRIES),
      .MON_BINS    (MON_BINS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tdc_valid_i  (tdc_valid_i),
      .tdc_time_i   (tdc_time_i),
      .tdc_parity_i (tdc_parity_i),
      .shot_strobe_i(shot_strobe_i),
      .shot_id_i    (shot_id_i),
      .evt_valid_o  (evt_valid_o),
      .evt_time_o   (evt_time_o),
      .evt_parity_o (evt_parity_o),
      .shot_strobe_o(shot_strobe_o),
      .shot_id_o    (shot_id_o),
      .code_delay_o (code_delay_o),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_o)
  );

  assign stat_fwd    = u_dut.u_stat_if.fwd;
  assign stat_early  = u_dut.u_stat_if.early;
  assign code_en_q   = u_dut.u_cfg_if.code_en_q;
  assign span_q      = u_dut.u_cfg_if.span_q;
  assign seq_clear   = u_dut.u_cfg_if.seq_clear;
  assign table_we    = u_dut.u_cfg_if.table_we;
  assign table_waddr = u_dut.u_cfg_if.table_waddr;
  assign table_wdata = u_dut.u_cfg_if.table_wdata;

  // Environment: reset in the first cycle, and at any cycle after it
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Shot numbers and the shot delay, counting the strobe of this edge
  assign shot_in     = shots_in_q + XC_ID_W'(shot_strobe_i);
  assign shot_out    = shots_out_q + XC_ID_W'(shot_strobe_o);
  assign event_delay = shot_strobe_i ? code_delay_o : shot_delay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shots_in_q   <= '0;
      shots_out_q  <= '0;
      shot_delay_q <= '0;
    end else begin
      shots_in_q   <= shot_in;
      shots_out_q  <= shot_out;
      shot_delay_q <= event_delay;
    end
  end

  // Lane rules of the specification
  for (genvar lane = 0; lane < LANES; lane++) begin : g_rule
    assign time_in[lane] = tdc_time_i[lane*XC_TS_W+:XC_TS_W];
    assign time_out[lane] = evt_time_o[lane*XC_TS_W+:XC_TS_W];
    assign offset[lane] = XC_TS_W'(taken_delay_q[lane]) << DELAY_SHIFT;
    assign parity_error[lane] = ^{taken_parity_q[lane], taken_time_q[lane]};
    assign early[lane] = !parity_error[lane] && (taken_time_q[lane] < offset[lane]);
    assign dehop_time[lane] = taken_time_q[lane] - offset[lane];
  end

  // Our lane pipelines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_q  <= '0;
      judged_valid_q <= '0;
      out_present_q  <= '0;
      counted_fwd_q  <= '0;
    end else begin
      taken_valid_q  <= tdc_valid_i;
      judged_valid_q <= taken_valid_q;
      out_present_q  <= judged_valid_q;
      counted_fwd_q  <= stat_fwd;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      taken_time_q[lane]    <= time_in[lane];
      taken_parity_q[lane]  <= tdc_parity_i[lane];
      taken_shot_q[lane]    <= shot_in;
      taken_delay_q[lane]   <= event_delay;
      judged_error_q[lane]  <= parity_error[lane];
      judged_early_q[lane]  <= early[lane];
      judged_time_q[lane]   <= parity_error[lane] ? taken_time_q[lane] : dehop_time[lane];
      judged_parity_q[lane] <= parity_error[lane] ? taken_parity_q[lane] : ^dehop_time[lane];
      judged_shot_q[lane]   <= taken_shot_q[lane];
      judged_delay_q[lane]  <= taken_delay_q[lane];
      out_error_q[lane]     <= judged_error_q[lane];
      out_time_q[lane]      <= judged_time_q[lane];
      out_parity_q[lane]    <= judged_parity_q[lane];
      out_shot_q[lane]      <= judged_shot_q[lane];
      out_delay_q[lane]     <= judged_delay_q[lane];
    end
  end

  // Every event leaves exactly once. It is counted forwarded or early at the edge after it is
  // judged, unless the reset is low at that edge, nothing else is counted, and the events counted
  // forwarded are the ones on the outputs after that edge.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (started && rst_n) begin
        assert ((stat_fwd[lane] || stat_early[lane]) == judged_valid_q[lane]);
        assert (!(stat_fwd[lane] && stat_early[lane]));
      end
      if (started) begin
        assert (evt_valid_o[lane] == counted_fwd_q[lane]);
      end
    end
  end

  // A forwarded event keeps its shot
  assign forwarded = evt_valid_o & out_present_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (started && forwarded[lane]) begin
        assert (shot_out == out_shot_q[lane]);
      end
    end
  end

  // The delay subtracted is the port value at the shot's strobe. It decides the early drop, and a
  // forwarded event loses it or passes untouched with a parity error. An idle lane drives zero.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (started && rst_n && judged_valid_q[lane]) begin
        assert (stat_early[lane] == judged_early_q[lane]);
      end
      if (started && forwarded[lane]) begin
        assert (time_out[lane] == out_time_q[lane]);
        assert (evt_parity_o[lane] == out_parity_q[lane]);
      end
      if (started && !evt_valid_o[lane]) begin
        assert (time_out[lane] == '0);
        assert (!evt_parity_o[lane]);
      end
    end
  end

  // Code state and port, with the index wrapping at the table depth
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

  assign span_mask = ~({DELAY_W{1'b1}} << span_clamp(span_q));
  assign next_delay = code_en_q ? (table_q[index_q] & span_mask) : '0;
  assign index_wraps = rst_n && shot_strobe_i && code_en_q && !seq_clear
      && (index_q == INDEX_W'(CODE_ENTRIES - 1));

  always_comb begin
    if (started) begin
      assert (code_delay_o == next_delay);
    end
  end

  // Invariants that make the proof inductive: our copies of the shot delay, the code state and
  // the first stages agree with the correlator's, and the strobes in its pipeline are the shots
  // counted in but not yet out.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe
    assign lane_valid_q[lane]      = u_dut.g_lane[lane].u_lane.valid_q;
    assign lane_time_q[lane]       = u_dut.g_lane[lane].u_lane.time_q;
    assign lane_parity_q[lane]     = u_dut.g_lane[lane].u_lane.parity_q;
    assign lane_event_q[lane]      = u_dut.g_lane[lane].u_lane.event_q;
    assign lane_early_q[lane]      = u_dut.g_lane[lane].u_lane.early_q;
    assign lane_error_q[lane]      = u_dut.g_lane[lane].u_lane.parity_error_q;
    assign lane_raw_time_q[lane]   = u_dut.g_lane[lane].u_lane.raw_time_q;
    assign lane_raw_parity_q[lane] = u_dut.g_lane[lane].u_lane.raw_parity_q;
    assign lane_dehop_time_q[lane] = u_dut.g_lane[lane].u_lane.dehop_time_q;
  end

  assign strobe_stages = {
    u_dut.u_seq.strobe_s3_q, u_dut.u_seq.strobe_s2_q, u_dut.u_seq.strobe_s1_q
  };

  if (INVARIANTS) begin : g_invariants
    always_comb begin
      if (started) begin
        assert (shot_delay_q == u_dut.u_seq.shot_delay_q);
        assert (table_q == u_dut.u_seq.table_q);
        assert (index_q == u_dut.u_seq.index_q);
        assert (shots_in_q == shots_out_q + XC_ID_W'(strobe_stages[0])
            + XC_ID_W'(strobe_stages[1]) + XC_ID_W'(strobe_stages[2]));
        for (int lane = 0; lane < LANES; lane++) begin
          assert (lane_valid_q[lane] == taken_valid_q[lane]);
          assert (lane_event_q[lane] == judged_valid_q[lane]);
          if (taken_valid_q[lane]) begin
            assert (lane_time_q[lane] == taken_time_q[lane]);
            assert (lane_parity_q[lane] == taken_parity_q[lane]);
            assert (taken_delay_q[lane] == shot_delay_q);
            assert (taken_shot_q[lane] == shots_in_q);
          end
          if (judged_valid_q[lane]) begin
            assert (lane_early_q[lane] == judged_early_q[lane]);
            assert (lane_error_q[lane] == judged_error_q[lane]);
            assert (judged_shot_q[lane] == shots_in_q - XC_ID_W'(strobe_stages[0]));
            if (judged_error_q[lane]) begin
              assert (lane_raw_time_q[lane] == judged_time_q[lane]);
              assert (lane_raw_parity_q[lane] == judged_parity_q[lane]);
            end else begin
              assert (lane_dehop_time_q[lane] == judged_time_q[lane]);
            end
          end
          if (out_present_q[lane]) begin
            assert (out_shot_q[lane] == shots_out_q + XC_ID_W'(strobe_stages[2]));
          end
        end
      end
    end
  end

  // Reachability of each property's antecedent
  always_comb begin
    if (started) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cover (forwarded[lane] && !out_error_q[lane] && (out_delay_q[lane] != '0));
        cover (forwarded[lane] && out_error_q[lane] && (out_delay_q[lane] != '0));
        cover (rst_n && stat_early[lane]);
        cover (forwarded[lane] && (out_shot_q[lane] != shots_in_q) && (out_delay_q[lane] != '0));
      end
      cover (rst_n && shot_strobe_i && code_en_q && (code_delay_o != '0));
      cover (!rst_n && ((taken_valid_q != '0) || (judged_valid_q != '0)) && (shot_delay_q != '0));
      cover (index_wraps && (table_q[0] != '0) && (table_q[CODE_ENTRIES-1] != '0));
      cover (rst_n && shot_strobe_i && table_we && (table_waddr == index_q) && code_en_q);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{shot_id_o, prdata_o, pready_o, pslverr_o, irq_o, shot_id_i};

  // Monitor: each window's set totals, counted from the inputs
  if (MONITOR) begin : g_monitor
    localparam int INPUT_EDGES = 2;
    localparam int RESULT_EDGES = MON_LATCH_EDGES - INPUT_EDGES;
    localparam int WINDOW_BITS = 2 * MON_TOTAL_W + 2 * MON_WINDOW_W + 1 + 2 * MON_K_W + MON_MIN_W
        + MON_RECIP_W;
    localparam logic [MON_TOTAL_W-1:0] TOTAL_MAX = '1;
    localparam int SEARCH_STAGES = 5;
    localparam int SEARCH_FIRST = 2;
    localparam int PRODUCT_STAGE = SEARCH_FIRST + SEARCH_STAGES;

    typedef struct packed {
      logic                   valid;
      logic [MON_TOTAL_W-1:0] total_a;
      logic [MON_TOTAL_W-1:0] total_b;
    } totals_t;

    function automatic logic [MON_TOTAL_W-1:0] total_add(input logic [MON_TOTAL_W-1:0] total,
                                                         input int unsigned add);
      return (32'(total) + add > 32'(TOTAL_MAX)) ? TOTAL_MAX : MON_TOTAL_W'(32'(total) + add);
    endfunction

    // A total with one stage of pending events applied, as the monitor will apply it
    function automatic logic [MON_TOTAL_W-1:0] total_step(input logic [MON_TOTAL_W-1:0] total,
                                                          input logic start, input int unsigned add);
      return total_add(start ? '0 : total, add);
    endfunction

    function automatic int unsigned ones(input logic [LANES-1:0] lanes);
      int unsigned count;
      count = 0;
      for (int lane = 0; lane < LANES; lane++) count += int'(lanes[lane]);
      return count;
    endfunction

    logic [        SPAN_W-1:0]                span;
    logic                                     strobe_set;
    logic                                     event_set;
    logic                                     shot_set_q;
    logic [   INPUT_EDGES-1:0][    LANES-1:0] event_q;
    logic [   INPUT_EDGES-1:0][    LANES-1:0][MON_BIN_W-1:0] bin_q;
    logic [   INPUT_EDGES-1:0]                set_q;
    logic [   INPUT_EDGES-1:0]                strobe_q;
    logic                                     mon_en;
    logic [  MON_WINDOW_W-1:0]                window;
    logic                                     open_q;
    logic [  MON_WINDOW_W-1:0]                shots_q;
    logic [  MON_WINDOW_W-1:0]                length_q;
    logic                                     strobe;
    logic                                     window_end;
    logic                                     window_start;
    logic                                     taking;
    int unsigned                              bins_used;
    int unsigned                              counted;
    logic [   MON_TOTAL_W-1:0]                total_a_q;
    logic [   MON_TOTAL_W-1:0]                total_b_q;
    totals_t                                  line_q          [RESULT_EDGES];
    totals_t                                  latched_q;

    assign span   = span_clamp(span_q);
    assign mon_en = u_dut.u_cfg_if.mon_en_q;
    assign window = u_dut.u_cfg_if.mon_window;

    // Shot sets: the top bit of the fired delay within the span that masked it
    assign strobe_set = (span != '0) && code_delay_o[span-1'b1];
    assign event_set = shot_strobe_i ? strobe_set : shot_set_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shot_set_q <= 1'b0;
        event_q    <= '0;
        set_q      <= '0;
        strobe_q   <= '0;
      end else begin
        if (shot_strobe_i) begin
          shot_set_q <= strobe_set;
        end
        event_q  <= {event_q[INPUT_EDGES-2:0], tdc_valid_i};
        set_q    <= {set_q[INPUT_EDGES-2:0], event_set};
        strobe_q <= {strobe_q[INPUT_EDGES-2:0], shot_strobe_i};
      end
      bin_q[0] <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        bin_q[0][lane] <= time_in[lane][XC_TS_W-1-:MON_BIN_W];
      end
      bin_q[INPUT_EDGES-1:1] <= bin_q[INPUT_EDGES-2:0];
    end

    // Windows at the monitor edge, two edges after the inputs
    assign strobe = strobe_q[INPUT_EDGES-1];
    assign window_end = mon_en && open_q && strobe && (shots_q == length_q);
    assign window_start = mon_en && strobe && (!open_q || (shots_q == length_q));
    assign taking = mon_en && (open_q || strobe);

    always_comb begin
      bins_used = 128 + (((1 << span) + 15) >> 4);
      if (bins_used > MON_BINS) bins_used = MON_BINS;
      counted = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (taking && event_q[INPUT_EDGES-1][lane] && (bin_q[INPUT_EDGES-1][lane] < bins_used)) begin
          counted++;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q    <= 1'b0;
        shots_q   <= '0;
        length_q  <= '0;
        total_a_q <= '0;
        total_b_q <= '0;
        latched_q <= '0;
        for (int stage = 0; stage < RESULT_EDGES; stage++) line_q[stage] <= '0;
      end else begin
        if (!mon_en) begin
          open_q <= 1'b0;
        end else if (window_start) begin
          open_q   <= 1'b1;
          shots_q  <= MON_WINDOW_W'(1);
          length_q <= (window == '0) ? MON_WINDOW_W'(1) : window;
        end else if (open_q && strobe) begin
          shots_q <= shots_q + 1'b1;
        end
        total_a_q <= total_step(total_a_q, window_start, set_q[INPUT_EDGES-1] ? 0 : counted);
        total_b_q <= total_step(total_b_q, window_start, set_q[INPUT_EDGES-1] ? counted : 0);
        line_q[0] <= '{valid: window_end, total_a: total_a_q, total_b: total_b_q};
        for (int stage = 1; stage < RESULT_EDGES; stage++) line_q[stage] <= line_q[stage-1];
        if (line_q[RESULT_EDGES-1].valid) begin
          latched_q <= line_q[RESULT_EDGES-1];
        end
      end
    end

    // Every window's result is reported at its fixed edge, and the latched set totals are always
    // those of the last window that ended, counted from the inputs
    always_comb begin
      if (started) begin
        assert (u_dut.u_mon_if.window_done == line_q[RESULT_EDGES-1].valid);
        assert (u_dut.u_mon_if.total_a == latched_q.total_a);
        assert (u_dut.u_mon_if.total_b == latched_q.total_b);
      end
    end

    // Invariants that make the proof inductive: our window, shot set and input stages agree with
    // the monitor's, our running totals are the monitor's with its two pending stages applied, and
    // each window on its way to the latches has our totals in every stage it passes.
    logic [        MON_TOTAL_W-1:0]                   hist_a;
    logic [        MON_TOTAL_W-1:0]                   hist_b;
    logic [        MON_TOTAL_W-1:0]                   pending_a;
    logic [        MON_TOTAL_W-1:0]                   pending_b;
    logic [        MON_TOTAL_W-1:0]                   ahead_a;
    logic [        MON_TOTAL_W-1:0]                   ahead_b;
    logic                                             hist_set;
    logic                                             hist_start;
    int unsigned                                      hist_events;
    logic                                             capture_set;
    logic                                             capture_start;
    int unsigned                                      capture_events;
    logic [SEARCH_STAGES-1:0]                         search_valid;
    logic [SEARCH_STAGES-1:0][         WINDOW_BITS-1:0] search_payload;
    totals_t                                          stage_totals[RESULT_EDGES];

    assign hist_a         = u_dut.u_monitor.u_hist.total_a_q;
    assign hist_b         = u_dut.u_monitor.u_hist.total_b_q;
    assign hist_set       = u_dut.u_monitor.u_hist.set_q;
    assign hist_start     = u_dut.u_monitor.u_hist.start_q;
    assign hist_events    = int'(u_dut.u_monitor.u_hist.events_q);
    assign capture_set    = u_dut.u_monitor.set_q;
    assign capture_start  = u_dut.u_monitor.start_q;
    assign capture_events = ones(u_dut.u_monitor.hit_q);

    assign pending_a = total_step(hist_a, hist_start, hist_set ? 0 : hist_events);
    assign pending_b = total_step(hist_b, hist_start, hist_set ? hist_events : 0);
    assign ahead_a = total_step(pending_a, capture_start, capture_set ? 0 : capture_events);
    assign ahead_b = total_step(pending_b, capture_start, capture_set ? capture_events : 0);

    assign search_valid = {
      u_dut.u_monitor.u_search.g_level[8].out_valid,
      u_dut.u_monitor.u_search.g_level[7].out_valid,
      u_dut.u_monitor.u_search.g_level[6].out_valid,
      u_dut.u_monitor.u_search.g_level[4].out_valid,
      u_dut.u_monitor.u_search.g_level[2].out_valid
    };
    assign search_payload = {
      u_dut.u_monitor.u_search.g_level[8].out_payload,
      u_dut.u_monitor.u_search.g_level[7].out_payload,
      u_dut.u_monitor.u_search.g_level[6].out_payload,
      u_dut.u_monitor.u_search.g_level[4].out_payload,
      u_dut.u_monitor.u_search.g_level[2].out_payload
    };

    // The monitor's copy of each stage: valid, and the totals where the stage holds them
    always_comb begin
      stage_totals[0] = '{valid: u_dut.u_monitor.end_q, total_a: pending_a, total_b: pending_b};
      stage_totals[1] = '{valid: u_dut.u_monitor.u_hist.end_q, total_a: hist_a, total_b: hist_b};
      for (int stage = 0; stage < SEARCH_STAGES; stage++) begin
        stage_totals[SEARCH_FIRST+stage] = '{
            valid: search_valid[stage],
            total_a: search_payload[stage][WINDOW_BITS-1-:MON_TOTAL_W],
            total_b: search_payload[stage][WINDOW_BITS-1-MON_TOTAL_W-:MON_TOTAL_W]
        };
      end
      stage_totals[PRODUCT_STAGE] = '{
          valid: u_dut.u_monitor.product_valid_q,
          total_a: u_dut.u_monitor.product_outcome_q.total_a,
          total_b: u_dut.u_monitor.product_outcome_q.total_b
      };
      stage_totals[PRODUCT_STAGE+1] = '{
          valid: u_dut.u_monitor.mean_valid_q,
          total_a: u_dut.u_monitor.mean_outcome_q.total_a,
          total_b: u_dut.u_monitor.mean_outcome_q.total_b
      };
      stage_totals[PRODUCT_STAGE+2] = '{
          valid: u_dut.u_monitor.excess_valid_q,
          total_a: u_dut.u_monitor.excess_outcome_q.total_a,
          total_b: u_dut.u_monitor.excess_outcome_q.total_b
      };
      stage_totals[PRODUCT_STAGE+3] = '{
          valid: u_dut.u_monitor.square_valid_q,
          total_a: u_dut.u_monitor.square_outcome_q.total_a,
          total_b: u_dut.u_monitor.square_outcome_q.total_b
      };
    end

    if (INVARIANTS) begin : g_invariants
      always_comb begin
        if (started) begin
          assert (shot_set_q == u_dut.u_seq.shot_set_q);
          assert (set_q[0] == u_dut.u_seq.shot_set_q);
          assert (set_q[1] == u_dut.u_seq.set_s2_q);
          assert (strobe_q[0] == u_dut.u_seq.strobe_s1_q);
          assert (strobe_q[1] == u_dut.u_seq.strobe_s2_q);
          for (int lane = 0; lane < LANES; lane++) begin
            assert (event_q[0][lane] == lane_valid_q[lane]);
            assert (event_q[1][lane] == lane_event_q[lane]);
            if (event_q[0][lane]) begin
              assert (bin_q[0][lane] == lane_time_q[lane][XC_TS_W-1-:MON_BIN_W]);
            end
            if (event_q[1][lane]) begin
              assert (bin_q[1][lane] == lane_raw_time_q[lane][XC_TS_W-1-:MON_BIN_W]);
            end
          end
          assert (open_q == u_dut.u_monitor.open_q);
          if (open_q) begin
            assert (shots_q == u_dut.u_monitor.shots_q);
            assert (length_q == u_dut.u_monitor.length_q);
            assert (shots_q <= length_q);
            assert (length_q != '0);
          end
          assert (total_a_q == ahead_a);
          assert (total_b_q == ahead_b);
          for (int stage = 0; stage < RESULT_EDGES; stage++) begin
            assert (line_q[stage].valid == stage_totals[stage].valid);
            if (line_q[stage].valid) begin
              assert (line_q[stage].total_a == stage_totals[stage].total_a);
              assert (line_q[stage].total_b == stage_totals[stage].total_b);
            end
          end
          assert (u_dut.u_mon_if.total_a == latched_q.total_a);
          assert (u_dut.u_mon_if.total_b == latched_q.total_b);
        end
      end
    end

    // Reachability: windows ending with events of both sets, at an edge that brings events of the
    // next window, and two windows on their way to the latches at once
    always_comb begin
      if (started) begin
        cover (line_q[RESULT_EDGES-1].valid && (line_q[RESULT_EDGES-1].total_a != '0)
            && (line_q[RESULT_EDGES-1].total_b != '0));
        cover (window_end && (counted != 0) && (total_a_q != '0));
        cover (line_q[RESULT_EDGES-1].valid && line_q[RESULT_EDGES-3].valid);
      end
    end
  end

endmodule
