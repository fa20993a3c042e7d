// Lock state, period and acceptance of the mirror phase tracker
interface kl_sc_track_if;
  import kl_sc_pkg::*;

  // State before the coming edge and after it
  lock_state_e         state_q;
  lock_state_e         state_d;

  // A rising edge accepted at the coming edge, and the period measured by it
  logic                rise;
  logic [PERIOD_W-1:0] period_d;

  // Registered results
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] half_q;
  logic [GROUP_W-1:0]  period_count_q;
  logic [LOCK_W-1:0]   good_count_q;
  fault_cause_t        cause_q;
  logic                arm_q;

  // Fault causes found at the coming edge, and Locked entered at it
  logic                fault_enter;
  logic                lock_enter;

  modport tracker(
      output state_q, output state_d, output rise, output period_d, output period_q,
      output half_q, output period_count_q, output good_count_q, output cause_q, output arm_q,
      output fault_enter, output lock_enter
  );
  modport user(
      input state_q, input state_d, input rise, input period_d, input period_q, input half_q,
      input period_count_q, input good_count_q, input cause_q, input arm_q, input fault_enter,
      input lock_enter
  );
endinterface
