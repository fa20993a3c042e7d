// Emission monitor: finds every toggle of the laser driver's emission line and sorts it into the
// window of the last fired strobe. A fired strobe closes the window before it and opens its own for
// the next EMIT_WINDOW edges. The first emission in a window is expected, every other one is
// unexpected, and a window that closes without one counts a missing emission.
module kl_sc_emit
  import kl_sc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               toggle_i,
          kl_sc_cfg_if.emit   cfg,
          kl_sc_track_if.user track,
          kl_sc_slot_if.emit  slot,
          kl_sc_stat_if.emit  stat
);

  logic                level_q;
  logic                emission;

  logic                open_q;
  logic                taken_q;
  logic [WINDOW_W-1:0] left_q;
  logic [WINDOW_W-1:0] window;
  logic                closing;
  logic                expected;
  logic                unexpected;
  logic                missing;

  // Emissions
  // The previous level is not reset, so a toggle seen during reset is not taken as an emission
  // after it.
  always_ff @(posedge clk) begin
    level_q <= toggle_i;
  end

  assign emission = toggle_i != level_q;

  // Window rules
  // An emission at the edge of a new fired strobe, or at the last edge of the window, still
  // belongs to the window that closes there.
  assign window = (cfg.active.emit_window == '0) ? WINDOW_W'(1) : cfg.active.emit_window;
  assign closing = open_q && (slot.fired || (left_q == WINDOW_W'(1)));
  assign expected = emission && open_q && !taken_q;
  assign unexpected = emission && !expected;
  assign missing = closing && !taken_q && !emission;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      taken_q <= 1'b0;
      left_q  <= '0;
    end else if (slot.fired) begin
      open_q  <= 1'b1;
      taken_q <= 1'b0;
      left_q  <= window;
    end else if (closing) begin
      open_q <= 1'b0;
    end else if (open_q) begin
      taken_q <= taken_q || emission;
      left_q  <= left_q - 1'b1;
    end
  end

  // Outputs
  assign slot.unexpected = unexpected;
  assign stat.emission   = emission;
  assign stat.missing    = missing;
  assign stat.unexpected = unexpected;

endmodule
