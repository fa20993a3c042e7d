// Assertions of the mirror phase tracker, bound into kl_sc_tracker
module kl_sc_track_chk
  import kl_sc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ok_i,
    input logic                        enable_d,
    input logic                        fault_clear,
    input logic         [  LOCK_W-1:0] lock_periods,
    input logic                        load,
    input logic                        unexpected,
    input lock_state_e                 state_q,
    input lock_state_e                 state_d,
    input logic                        rise,
    input logic         [ GROUP_W-1:0] period_count_q,
    input logic         [  LOCK_W-1:0] good_count_q,
    input fault_cause_t                cause_q,
    input logic                        arm_q,
    input logic                        fault_enter,
    input logic                        lock_enter,
    input logic         [PERIOD_W-1:0] period_run_q,
    input logic                        period_full_q
);

  localparam logic [LOCK_W-1:0] GOOD_MAX = '1;

  logic              locked;
  logic [LOCK_W-1:0] lock_least;

  assign locked = state_q == ST_LOCKED;
  assign lock_least = (lock_periods == '0) ? LOCK_W'(1) : lock_periods;

  // Reset
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> (state_q == ST_OFF) && !arm_q && (cause_q == '0) &&
      (good_count_q == '0) && (period_count_q == '0));

  // State register and arm
  a_state_step :
  assert property (@(posedge clk) rst_n |=> state_q == $past(state_d));

  a_arm_locked :
  assert property (@(posedge clk) rst_n |=> arm_q == locked);

  a_arm_falls_at_fault :
  assert property (@(posedge clk) rst_n && fault_enter |=> !arm_q);

  // Transitions
  a_off_when_disabled :
  assert property (@(posedge clk) rst_n && !enable_d |=> state_q == ST_OFF);

  a_enable_acquires :
  assert property (@(posedge clk) rst_n && (state_q == ST_OFF) && enable_d |-> state_d == ST_ACQUIRE);

  a_fault_only_from_locked :
  assert property (@(posedge clk) rst_n && (state_d == ST_FAULT) && (state_q != ST_FAULT)
      |-> locked);

  a_lock_only_at_rise :
  assert property (@(posedge clk) rst_n && (state_d == ST_LOCKED) && !locked
      |-> (state_q == ST_ACQUIRE) && rise);

  a_lock_after_good_run :
  assert property (@(posedge clk) rst_n && lock_enter |=> good_count_q >= $past(lock_least));

  a_fault_holds :
  assert property (@(posedge clk) rst_n && (state_q == ST_FAULT) && enable_d && !fault_clear
      |-> state_d == ST_FAULT);

  a_fault_clear_acquires :
  assert property (@(posedge clk) rst_n && (state_q == ST_FAULT) && enable_d && fault_clear
      |-> state_d == ST_ACQUIRE);

  a_locked_never_acquires :
  assert property (@(posedge clk) rst_n && locked |-> state_d != ST_ACQUIRE);

  a_enter_flags :
  assert property (@(posedge clk) rst_n |-> (fault_enter == (locked && (state_d == ST_FAULT))) &&
      (lock_enter == ((state_q == ST_ACQUIRE) && (state_d == ST_LOCKED))));

  // Faults while Locked
  a_unexpected_faults :
  assert property (@(posedge clk) rst_n && locked && enable_d && unexpected
      |-> fault_enter ##1 cause_q.unexpected);

  a_mirror_ok_faults :
  assert property (@(posedge clk) rst_n && locked && enable_d && !ok_i
      |-> fault_enter ##1 cause_q.mirror_ok);

  // Fault causes
  a_cause_set :
  assert property (@(posedge clk) rst_n && fault_enter |=> cause_q != '0);

  a_cause_kept :
  assert property (@(posedge clk) rst_n && fault_enter && !fault_clear |=> (cause_q & $past(
      cause_q
  )) == $past(
      cause_q
  ));

  a_cause_held :
  assert property (@(posedge clk) rst_n && !fault_enter && !fault_clear |=> cause_q == $past(
      cause_q
  ));

  a_cause_cleared :
  assert property (@(posedge clk) rst_n && !fault_enter && fault_clear |=> cause_q == '0);

  // Edges and counts
  a_no_edge_when_idle :
  assert property (@(posedge clk) rst_n && ((state_q == ST_OFF) || (state_q == ST_FAULT))
      |-> !rise);

  a_load :
  assert property (@(posedge clk) rst_n |-> load == (!locked || rise));

  a_period_count :
  assert property (@(posedge clk) rst_n |=> period_count_q == $past(
      period_count_q + GROUP_W'(rise)
  ));

  a_good_step :
  assert property (@(posedge clk) rst_n |=> (good_count_q == '0) || (good_count_q == $past(
      good_count_q
  )) || (good_count_q == $past(
      good_count_q + 1'b1
  )));

  // The saturation flag follows the running period
  a_period_full :
  assert property (@(posedge clk) rst_n |=> period_full_q == (period_run_q == PERIOD_MAX));

  a_good_saturates :
  assert property (@(posedge clk) rst_n && (good_count_q == GOOD_MAX)
      |=> (good_count_q == GOOD_MAX) || (good_count_q == '0));

endmodule
