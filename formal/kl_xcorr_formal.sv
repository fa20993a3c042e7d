// Formal harness of the correlator, at two lanes and four table entries unless overridden. Every
// input is free, the APB and the reset included, so coding, span, table and SEQ_CLEAR change at
// any edge. We carry each event through our own copy of the lane pipeline with its shot number and
// the code port value at its shot's strobe, and check that it leaves exactly once, keeps its shot
// and loses exactly that delay.
module kl_xcorr_formal
  import kl_xc_pkg::*;
#(
    parameter  bit INVARIANTS   = 1'b1,
    parameter  int LANES        = 2,
    parameter  int CODE_ENTRIES = 4,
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
      .CODE_ENTRIES(CODE_ENTRIES)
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

endmodule
