// Assertions of the ingest unit, bound into kl_ingest
module kl_ingest_chk
  import kl_pkg::*;
#(
    parameter int PUSH_LATENCY = 2,
    parameter int DROP_LATENCY = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic     [ LANES-1:0]            tdc_valid,
    input logic     [ LANES-1:0]            push,
    input logic     [ LANES-1:0]            fifo_full,
    input logic     [ LANES-1:0]            fifo_valid,
    input logic     [ LANES-1:0]            fifo_pop,
    input logic     [ LANES-1:0]            drop_valid,
    input kl_drop_e [ LANES-1:0]            drop_reason,
    input logic     [ LANES-1:0][CNT_W-1:0] drop_count,
    input logic                             open,
    input logic                             close,
    input logic                             frame_open,
    input logic     [SPAN_W-1:0]            span,
    input logic     [SPAN_W-1:0]            close_span
);

  localparam int OCC_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [OCC_W-1:0] OCC_FULL = OCC_W'(unsigned'(FIFO_DEPTH));
  localparam logic [CNT_W-1:0] ONE_DROP = 1;
  localparam logic [SPAN_W-1:0] ONE_SHOT = 1;

  logic                        out_of_reset_q;
  logic                        past_valid_q;
  logic [LANES-1:0][OCC_W-1:0] occupancy_q;

  // Cycles with a defined past
  // A disable condition is read as it is, not sampled, so a flag that rose at the first edge out of
  // a one-edge reset would already enable checks whose $past still holds the value from before the
  // reset. The flag therefore rises one edge later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      past_valid_q   <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      past_valid_q   <= out_of_reset_q;
    end
  end

  // Reference occupancy of every FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        occupancy_q[l] <= occupancy_q[l] + OCC_W'(push[l]) - OCC_W'(fifo_pop[l]);
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane

    // FIFO
    a_push_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[l] |-> !fifo_full[l] && (occupancy_q[l] < OCC_FULL));

    a_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_pop[l] |-> fifo_valid[l] && (occupancy_q[l] != '0));

    a_full_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_full[l] == (occupancy_q[l] == OCC_FULL));

    a_valid_flag :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_valid[l] == (occupancy_q[l] != '0));

    // Every event is pushed or dropped once
    a_event_pushed :
    assert property (@(posedge clk) disable iff (!rst_n)
        tdc_valid[l] ##PUSH_LATENCY push[l] |-> ##(DROP_LATENCY - PUSH_LATENCY) !drop_valid[l]);

    a_event_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        tdc_valid[l] ##PUSH_LATENCY !push[l] |-> ##(DROP_LATENCY - PUSH_LATENCY) drop_valid[l]);

    a_push_has_event :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) push[l] |-> $past(
        tdc_valid[l], PUSH_LATENCY
    ));

    a_drop_has_event :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) drop_valid[l] |-> $past(
        tdc_valid[l], DROP_LATENCY
    ));

    a_drop_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_valid[l] |-> drop_reason[l] inside {DROP_PARITY, DROP_WINDOW, DROP_HOT, DROP_OVERRUN,
                                                 DROP_FIFO});

    // Frame drop counter steps by one and saturates
    a_drop_count_step :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) !$past(
        close
    ) |-> (drop_count[l] == $past(
        drop_count[l]
    )) || (drop_count[l] == $past(
        drop_count[l]
    ) + 1'b1));

    a_drop_count_restart :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) $past(
        close
    ) |-> drop_count[l] <= ONE_DROP);
  end

  // Frames open and close in turn
  a_close_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) close |-> $past(
      frame_open
  ));

  a_open_closed_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) open && !close |-> !$past(
      frame_open
  ));

  a_frame_state :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) frame_open == (($past(
      frame_open
  ) && !close) || open));

  // Spans start at one and never wrap
  a_span_start :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> span == ONE_SHOT);

  a_span_grows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) frame_open && $past(
      frame_open
  ) && !open |-> span >= $past(
      span
  ));

  a_close_span :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q)
      close |-> (close_span != '0) && (close_span >= $past(
      span
  )));

endmodule
