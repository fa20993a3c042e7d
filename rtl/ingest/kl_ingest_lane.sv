// Checks of one TDC lane, with its hot count and per-frame drop counter.
// The event is registered, then its parity and bin are registered next to the frame state that the
// shot tracker decides for the same input edge. In that cycle the five checks run in order and the
// event is either pushed into the burst FIFO or dropped for exactly one reason. The drop counter
// hands its value over with the close pulse and restarts, so drops outside any frame go to the
// next one.
module kl_ingest_lane
  import kl_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 tdc_valid,
    input  logic     [ TS_W-1:0] tdc_time,
    input  logic                 tdc_parity,
    input  logic                 frame_open,
    input  logic                 open_pulse,
    input  logic                 close_pulse,
    input  logic     [BIN_W-1:0] blank_end,
    input  logic     [BIN_W-1:0] range_limit,
    input  logic     [HOT_W-1:0] hot_limit,
    input  logic                 frame_overrun,
    input  logic                 fifo_full,
    output logic                 push,
    output logic     [BIN_W-1:0] push_bin,
    output logic                 pending,
    output logic                 drop_valid,
    output kl_drop_e             drop_reason,
    output logic                 hot_set,
    output logic                 hot,
    output logic     [CNT_W-1:0] drop_count
);

  logic                       valid_q;
  logic     [       TS_W-1:0] time_q;
  logic                       parity_q;

  logic                       event_q;
  logic                       parity_error_q;
  logic     [BIN_FIELD_W-1:0] bin_q;

  logic                       mask_q;
  logic     [      HOT_W-1:0] count_q;
  logic     [      CNT_W-1:0] drop_count_q;
  logic                       drop_valid_q;
  kl_drop_e                   drop_reason_q;
  logic                       hot_set_q;

  logic                       outside;
  logic                       mask_now;
  logic     [      HOT_W-1:0] count_now;
  logic                       hot_on;
  logic                       over_limit;
  logic                       pass_window;
  logic                       drop_hot;
  logic                       pass_hot;
  logic                       drop_overrun;
  logic                       accept;
  logic                       drop;
  kl_drop_e                   reason;
  logic     [      CNT_W-1:0] drop_base;

  // Input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      time_q   <= '0;
      parity_q <= 1'b0;
    end else begin
      valid_q  <= tdc_valid;
      time_q   <= tdc_time;
      parity_q <= tdc_parity;
    end
  end

  // Parity and bin
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q        <= 1'b0;
      parity_error_q <= 1'b0;
      bin_q          <= '0;
    end else begin
      event_q        <= valid_q;
      parity_error_q <= ^{parity_q, time_q};
      bin_q          <= time_q[TS_W-1:TS_FRAC_W];
    end
  end

  // Window
  assign outside = ~frame_open | bin_q[BIN_W] | (bin_q[BIN_W-1:0] < blank_end)
      | (bin_q[BIN_W-1:0] > range_limit);

  // Hot lane, cleared by the frame that opens in this cycle
  assign mask_now = mask_q & ~open_pulse;
  assign count_now = open_pulse ? '0 : count_q;
  assign hot_on = hot_limit != '0;
  assign over_limit = hot_on & (mask_now | (count_now >= hot_limit));

  // Checks in order
  assign pass_window = event_q & ~parity_error_q & ~outside;
  assign drop_hot = pass_window & over_limit;
  assign pass_hot = pass_window & ~over_limit;
  assign drop_overrun = pass_hot & frame_overrun;
  assign accept = pass_hot & ~frame_overrun & ~fifo_full;
  assign drop = event_q & ~accept;

  always_comb begin
    if (parity_error_q) begin
      reason = DROP_PARITY;
    end else if (outside) begin
      reason = DROP_WINDOW;
    end else if (drop_hot) begin
      reason = DROP_HOT;
    end else if (drop_overrun) begin
      reason = DROP_OVERRUN;
    end else begin
      reason = DROP_FIFO;
    end
  end

  // Hot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q  <= 1'b0;
      count_q <= '0;
    end else begin
      mask_q  <= mask_now | drop_hot;
      count_q <= count_now + HOT_W'(pass_hot & hot_on);
    end
  end

  // Drop counter of the frame
  // The close pulse hands over the count before this cycle's event, which belongs to the next
  // frame.
  assign drop_base = close_pulse ? '0 : drop_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (drop && drop_base != CNT_MAX) begin
      drop_count_q <= drop_base + 1'b1;
    end else begin
      drop_count_q <= drop_base;
    end
  end

  // Statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_q  <= 1'b0;
      drop_reason_q <= DROP_PARITY;
      hot_set_q     <= 1'b0;
    end else begin
      drop_valid_q  <= drop;
      drop_reason_q <= reason;
      hot_set_q     <= drop_hot & ~mask_now;
    end
  end

  assign push        = accept;
  assign push_bin    = bin_q[BIN_W-1:0];
  assign pending     = event_q;
  assign drop_valid  = drop_valid_q;
  assign drop_reason = drop_reason_q;
  assign hot_set     = hot_set_q;
  assign hot         = mask_q;
  assign drop_count  = drop_count_q;

endmodule
