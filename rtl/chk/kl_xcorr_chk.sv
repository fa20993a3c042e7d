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
    input logic [        CODE_ENTRIES-1:0][DELAY_W-1:0] code_table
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

endmodule
