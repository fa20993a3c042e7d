// Assertions of the emission monitor and the fire rule it sees, bound into kl_sc_emit
module kl_sc_emit_chk
  import kl_sc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       toggle_i,
    input logic        [WINDOW_W-1:0] emit_window,
    input lock_state_e                state_q,
    input lock_state_e                state_d,
    input logic                       fired,
    input logic                       unexpected,
    input logic                       emission,
    input logic                       missing,
    input logic                       stat_unexpected
);

  logic                open_q;
  logic                taken_q;
  logic [WINDOW_W-1:0] age_q;
  logic [WINDOW_W-1:0] length_q;
  logic                expected;
  logic                last_edge;
  logic                closing;

  // Our own window, counted up from the fired strobe
  assign expected  = emission && !unexpected;
  assign last_edge = open_q && (age_q == length_q);
  assign closing   = open_q && (fired || last_edge);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      taken_q  <= 1'b0;
      age_q    <= '0;
      length_q <= '0;
    end else if (fired) begin
      open_q   <= 1'b1;
      taken_q  <= 1'b0;
      age_q    <= WINDOW_W'(1);
      length_q <= (emit_window == '0) ? WINDOW_W'(1) : emit_window;
    end else if (last_edge) begin
      open_q <= 1'b0;
    end else if (open_q) begin
      taken_q <= taken_q || expected;
      age_q   <= age_q + 1'b1;
    end
  end

  // Fire rule
  a_fire_locked :
  assert property (@(posedge clk) rst_n && fired
      |-> (state_q == ST_LOCKED) && (state_d == ST_LOCKED));

  // Emissions
  a_emission_is_change :
  assert property (@(posedge clk) rst_n |=> emission == (toggle_i != $past(toggle_i)));

  a_unexpected_port :
  assert property (@(posedge clk) rst_n |-> (unexpected == stat_unexpected) &&
      (!unexpected || emission));

  // Windows
  a_expected_in_window :
  assert property (@(posedge clk) rst_n && expected |-> open_q && !taken_q);

  a_one_expected :
  assert property (@(posedge clk) rst_n && open_q && taken_q && emission |-> unexpected);

  a_missing_at_close :
  assert property (@(posedge clk) rst_n && missing |-> closing && !taken_q && !emission);

  a_window_resolved :
  assert property (@(posedge clk) rst_n && closing |-> taken_q || expected || missing);

endmodule
