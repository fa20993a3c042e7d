// De-hop lane of the correlator.
// The event is registered, then its shot's delay is subtracted and the result compared in the
// second stage, where the counters see it. The monitor takes the raw event of the second stage. The third stage drives the lane toward
// kl_top: a parity error passes untouched, an event before our pulse is dropped, and every other
// event leaves with its de-hopped time and fresh even parity.
module kl_xc_lane
  import kl_xc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            valid_i,
    input  logic              [XC_TS_W-1:0] time_i,
    input  logic                            parity_i,
    output logic                            valid_o,
    output logic              [XC_TS_W-1:0] time_o,
    output logic                            parity_o,
           kl_xc_shot_if.lane               shot,
    output logic                            event_o,
    output logic              [XC_TS_W-1:0] raw_time_o,
    output logic                            fwd_o,
    output logic                            early_o
);

  logic               valid_q;
  logic [XC_TS_W-1:0] time_q;
  logic               parity_q;

  logic               event_q;
  logic [XC_TS_W-1:0] raw_time_q;
  logic               raw_parity_q;
  logic [XC_TS_W-1:0] dehop_time_q;
  logic               early_q;
  logic               parity_error_q;

  logic               valid_out_q;
  logic [XC_TS_W-1:0] time_out_q;
  logic               parity_out_q;

  logic [XC_TS_W-1:0] offset;
  logic [  XC_TS_W:0] difference;
  logic               parity_error;
  logic               forward;
  logic               pass_raw;

  // Input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      time_q   <= '0;
      parity_q <= 1'b0;
    end else begin
      valid_q  <= valid_i;
      time_q   <= time_i;
      parity_q <= parity_i;
    end
  end

  // Subtract and compare
  // The borrow of the subtraction is the early compare, so the stage holds one 16-bit subtract.
  assign offset = XC_TS_W'(shot.delay) << DELAY_SHIFT;
  assign difference = {1'b0, time_q} - {1'b0, offset};
  assign parity_error = ^{parity_q, time_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q        <= 1'b0;
      raw_time_q     <= '0;
      raw_parity_q   <= 1'b0;
      dehop_time_q   <= '0;
      early_q        <= 1'b0;
      parity_error_q <= 1'b0;
    end else begin
      event_q        <= valid_q;
      raw_time_q     <= time_q;
      raw_parity_q   <= parity_q;
      dehop_time_q   <= difference[XC_TS_W-1:0];
      early_q        <= difference[XC_TS_W] & ~parity_error;
      parity_error_q <= parity_error;
    end
  end

  assign forward  = event_q & ~early_q;
  assign pass_raw = forward & parity_error_q;

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_out_q  <= 1'b0;
      time_out_q   <= '0;
      parity_out_q <= 1'b0;
    end else begin
      valid_out_q <= forward;
      if (pass_raw) begin
        time_out_q   <= raw_time_q;
        parity_out_q <= raw_parity_q;
      end else if (forward) begin
        time_out_q   <= dehop_time_q;
        parity_out_q <= ^dehop_time_q;
      end else begin
        time_out_q   <= '0;
        parity_out_q <= 1'b0;
      end
    end
  end

  assign valid_o    = valid_out_q;
  assign time_o     = time_out_q;
  assign parity_o   = parity_out_q;

  assign event_o    = event_q;
  assign raw_time_o = raw_time_q;
  assign fwd_o      = forward;
  assign early_o    = event_q & early_q;

endmodule
