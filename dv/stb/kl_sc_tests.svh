// Tests of the scheduler's own testbench

real   plant_period = 16650.0;
int    target_misses = 0;

// A probe misleads the bench or programs the design against the bench's plan, so that a check is
// seen to fail: cap, landing, lead, offset, slot_min, timeout, lock, ok
string probe = "";

// Settings
function automatic sched_setup_t default_setup(real period);
  sched_setup_t setup;
  setup.t_min = int'(period * 0.8);
  setup.t_max = int'(period * 1.25);
  setup.t_jump = int'(period * 0.001) + 24;
  setup.duty_tol = int'(period * 0.01) + 24;
  setup.edge_timeout = int'(period * 0.75);
  setup.blank = 64;
  setup.lock_periods = 2;
  setup.offset = -(int'($floor(mirror.delay)) + 2);
  setup.slot_min = SLOT_MIN_FLOOR;
  setup.frame_shots = 16;
  setup.emit_window = 512;
  setup.landing_window = 400;
  setup.pulse_energy = 1 + rng.below(3);
  setup.refill_period = 3330;
  setup.region_cap = 64 * setup.pulse_energy;
  setup.region_refill = 8 * setup.pulse_energy;
  setup.global_cap = 512 * setup.pulse_energy;
  setup.global_refill = 32 * setup.pulse_energy;
  setup.landing_lead = LandingLeadReset;
  return setup;
endfunction

task automatic apply_setup(sched_setup_t setup);
  write_reg(SC_T_MIN, 32'(setup.t_min));
  write_reg(SC_T_MAX, 32'(setup.t_max));
  write_reg(SC_T_JUMP, 32'(setup.t_jump));
  write_reg(SC_DUTY_TOL, 32'(setup.duty_tol));
  write_reg(SC_EDGE_TIMEOUT, 32'(setup.edge_timeout));
  write_reg(SC_TRACK, {8'h00, 8'(setup.lock_periods), 16'(setup.blank)});
  write_reg(SC_OFFSET, 32'(setup.offset) & 32'hffff);
  write_reg(SC_SLOT_MIN, 32'(setup.slot_min));
  write_reg(SC_FRAME_SHOTS, 32'(setup.frame_shots));
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'(setup.emit_window)});
  if (!enabled) begin
    write_reg(SC_PULSE_ENERGY, 32'(setup.pulse_energy));
    write_reg(SC_REFILL_PERIOD, 32'(setup.refill_period));
    laser.energy = setup.pulse_energy;
  end
  write_reg(SC_REGION_CAP, 32'(setup.region_cap));
  write_reg(SC_REGION_REFILL, 32'(setup.region_refill));
  write_reg(SC_GLOBAL_CAP, 32'(setup.global_cap));
  write_reg(SC_GLOBAL_REFILL, 32'(setup.global_refill));
  write_reg(ScLandingLead, 32'(setup.landing_lead));
endtask

function automatic logic [31:0] ctrl_word(bit enable, bit fault_clear = 0, bit swap = 0,
                                          bit stat_clear = 0, bit log_pop = 0);
  logic [31:0] word = '0;
  word[CTRL_ENABLE] = enable;
  word[CTRL_FAULT_CLEAR] = fault_clear;
  word[CTRL_SWAP] = swap;
  word[CTRL_STAT_CLEAR] = stat_clear;
  word[CTRL_LOG_POP] = log_pop;
  return word;
endfunction

task automatic enable_block();
  write_reg(SC_CTRL, ctrl_word(1));
endtask

task automatic disable_block();
  write_reg(SC_CTRL, ctrl_word(0));
endtask

task automatic fault_clear();
  write_reg(SC_CTRL, ctrl_word(1, 1));
endtask

// Plant
task automatic start_mirror(real period, real jitter, int pairs, real span, real drift);
  plant_period = period;
  mirror.jitter = jitter;
  mirror.chatter_pairs = pairs;
  mirror.chatter_span = span;
  mirror.drift = drift;
  mirror.start(period, rng.uniform());
  $fwrite(scene_fd, "cfg mirror %.3f delay %.3f jitter %.2f chatter %0d %.2f drift %.3g\n", period,
          mirror.delay, jitter, pairs, span, drift);
endtask

function automatic void set_span(int span_ns);
  code.span_ns = span_ns;
  laser.span_ns = span_ns;
endfunction

function automatic real pick_rate(real low_hz, real high_hz);
  return 333.0e6 / rng.range(low_hz, high_hz);
endfunction

// Tables
task automatic load_idle(kl_sc_table table_in);
  for (int index = 0; index < table_in.size(); index++) begin
    write_reg(12'(SC_SEG_BASE + 8 * index), table_in.lo_word(index));
    write_reg(12'(SC_SEG_BASE + 8 * index + 4), table_in.hi_word(index));
  end
  seg_readable = (banks[0].size() < banks[1].size()) ? banks[0].size() : banks[1].size();
endtask

// Both banks hold the table, so that a reset, which makes bank 0 active, finds it too
task automatic load_both(kl_sc_table table_in);
  if (enabled) $fatal(1, "load_both while enabled");
  load_idle(table_in);
  write_reg(SC_CTRL, ctrl_word(0, 0, 1));
  load_idle(table_in);
endtask

function automatic longint phase_of(real cycles, real period);
  return longint'($ceil(cycles * real'(PHASE_FULL) / period));
endfunction

function automatic int region_at(real phase, int regions);
  real angle = $sin(6.283185307179586 * phase);
  int  region = int'($floor((angle + 1.0) / 2.0 * real'(regions)));
  return (region >= regions) ? regions - 1 : region;
endfunction

// Slots on one grid from 40 cycles after the rising edge, spaced slot_cycles apart and split into
// segments whose region follows the mirror angle. The last segment holds one slot, and the gap to
// the next period's first slot is at least slot_cycles. Segments near a turnaround may have FIRE
// clear.
function automatic kl_sc_table grid_table(real period, real slot_cycles, int segments, int regions,
                                          bit turnarounds);
  kl_sc_table table_out = new();
  longint step = phase_of(slot_cycles, period);
  longint first = phase_of(40.0, period);
  longint span = PHASE_FULL - first - phase_of(slot_cycles + 48.0, period);
  int slots = int'(span / step) + 1;
  if (segments > slots) segments = slots;
  for (int segment = 0; segment < segments; segment++) begin
    int     first_slot = (segment * (slots - 1)) / (segments - 1 > 0 ? segments - 1 : 1);
    int     next_slot = ((segment + 1) * (slots - 1)) / (segments - 1 > 0 ? segments - 1 : 1);
    longint start = first + longint'(first_slot) * step;
    real    centre;
    if (segment == segments - 1) begin
      start = first + longint'(slots - 1) * step;
      next_slot = slots;
    end
    centre = (real'(start) + 0.5 * real'(longint'(next_slot - first_slot) * step)) / real'(PHASE_FULL);
    table_out.add(start, (segment == segments - 1) ? 64'hff_ffff : step, region_at(centre, regions),
                  !(turnarounds && ($sin(6.283185307179586 * centre) > 0.9 ||
                                    $sin(6.283185307179586 * centre) < -0.9)));
  end
  return table_out;
endfunction

function automatic int table_slot_count(kl_sc_table table_in);
  longint phases[$];
  table_in.slot_phases(phases);
  return phases.size();
endfunction

// Register traffic
function automatic logic [11:0] readable_address();
  int pick = rng.below(100);
  if (pick < 18) return SC_STATUS;
  if (pick < 26) return SC_IRQ_STATUS;
  if (pick < 30) return SC_FAULT_CAUSE;
  if (pick < 36) return 12'(SC_PERIOD + 4 * rng.below(3));
  if (pick < 52) return 12'(SC_STROBE_COUNT + 4 * rng.below(11));
  if (pick < 60) return 12'(SC_LOG_GROUP + 4 * rng.below(3));
  if (pick < 66) return SC_GLOBAL_CREDIT;
  if (pick < 76) return 12'(SC_REGION_CREDIT_BASE + 4 * rng.below(REGIONS));
  if (pick < 82) return 12'(SC_T_MIN + 4 * rng.below(6));
  if (pick < 88) return 12'(SC_OFFSET + 4 * rng.below(11));
  if (pick < 94 && seg_readable > 0) return 12'(SC_SEG_BASE + 4 * rng.below(2 * seg_readable));
  return (rng.below(2) == 0) ? SC_CTRL : SC_IRQ_ENABLE;
endfunction

task automatic random_read();
  logic [31:0] data;
  read_reg(readable_address(), data);
endtask

// Lets the plant run, with register reads in between
task automatic run_for(longint cycles, real read_chance);
  longint stop_edge = longint'(edge_count) + cycles;
  while (longint'(edge_count) < stop_edge) begin
    if (rng.chance(read_chance)) random_read();
    else wait_cycles(1 + rng.below(64));
  end
endtask

task automatic run_periods(real periods, real read_chance);
  run_for(longint'(periods * plant_period), read_chance);
endtask

task automatic read_all();
  logic [31:0] data;
  for (int address = 'h000; address <= 'h034; address += 4) read_reg(12'(address), data);
  for (int address = 'h040; address <= 'h068; address += 4) read_reg(12'(address), data);
  for (int address = 'h080; address <= 'h0a8; address += 4) read_reg(12'(address), data);
  for (int address = 'h0c0; address <= 'h0c8; address += 4) read_reg(12'(address), data);
  read_reg(SC_GLOBAL_CREDIT, data);
  for (int region = 0; region < REGIONS; region++) begin
    read_reg(12'(SC_REGION_CREDIT_BASE + 4 * region), data);
  end
endtask

// Waits for laser_arm_o to reach the level, as a pace for the stimulus only
task automatic wait_arm(bit level, real periods, output bit reached);
  longint stop_edge = longint'(edge_count) + longint'(periods * plant_period);
  reached = 0;
  while (longint'(edge_count) < stop_edge) begin
    if (arm === level) begin
      reached = 1;
      return;
    end
    if (rng.chance(0.01)) random_read();
    else wait_cycles(1 + rng.below(32));
  end
endtask

task automatic expect_lock(real periods);
  bit reached;
  wait_arm(1, periods, reached);
  if (!reached) report_error($sformatf("no lock within %.1f periods by edge %0d", periods, edge_count));
endtask

task automatic read_state(output int state);
  logic [31:0] data;
  read_reg(SC_STATUS, data);
  state = int'(data[1:0]);
endtask

// Accepted rising edges, as the plant's comparator and the synchronizer give them
function automatic void accepted_rising(ref longint edges[$]);
  edges.delete();
  foreach (mirror.crossings[index]) begin
    if (mirror.crossings[index].cancelled || !mirror.crossings[index].rising) continue;
    if (mirror.crossings[index].first_edge < 0) continue;
    edges.push_back(mirror.crossings[index].first_edge + 2);
  end
endfunction

function automatic longint next_rising(longint after_edge);
  longint edges[$];
  accepted_rising(edges);
  foreach (edges[index]) if (edges[index] > after_edge) return edges[index];
  return EDGE_NEVER;
endfunction

// Slot edges of the walks ahead for a clean mirror and a table whose slots are all spaced well
function automatic void predict_slots(longint after_edge, int count, ref longint slot_edges[$]);
  longint edges [$];
  longint phases[$];
  accepted_rising(edges);
  active_table().slot_phases(phases);
  slot_edges.delete();
  for (int index = 1; index < edges.size(); index++) begin
    longint period = edges[index] - edges[index-1];
    foreach (phases[slot]) begin
      longint slot_edge = edges[index] + longint'(written.offset) + ((phases[slot] * period) >> 24);
      if (slot_edge > after_edge && slot_edge < edges[index] + period - 8) begin
        slot_edges.push_back(slot_edge);
        if (slot_edges.size() >= count) return;
      end
    end
  end
endfunction

// Next slot edge, or accepted rising edge, at least margin edges ahead. The plant plans its
// crossings half a period ahead, so the bench waits for one to be known.
task automatic await_slot(longint margin, output longint slot_edge);
  longint slot_edges[$];
  repeat (64) begin
    predict_slots(longint'(edge_count) + margin, 1, slot_edges);
    if (slot_edges.size() > 0) begin
      slot_edge = slot_edges[0];
      return;
    end
    wait_cycles(longint'(plant_period / 32.0));
  end
  $fatal(1, "no slot edge can be predicted at edge %0d", edge_count);
endtask

task automatic await_slots(longint margin, int count, ref longint slot_edges[$]);
  repeat (64) begin
    predict_slots(longint'(edge_count) + margin, count, slot_edges);
    if (slot_edges.size() >= count) return;
    wait_cycles(longint'(plant_period / 32.0));
  end
  $fatal(1, "no %0d slot edges can be predicted at edge %0d", count, edge_count);
endtask

task automatic await_rising(longint margin, output longint rising);
  repeat (64) begin
    rising = next_rising(longint'(edge_count) + margin);
    if (rising != EDGE_NEVER) return;
    wait_cycles(longint'(plant_period / 32.0));
  end
  $fatal(1, "no rising edge can be predicted at edge %0d", edge_count);
endtask

// Targets
function automatic void target_miss(string message);
  target_misses++;
  report_error({"MISS target ", message});
endfunction

function automatic longint first_fired_after(longint edge_index);
  foreach (strobes[index]) begin
    if (strobes[index].edge_index > edge_index && strobes[index].fire) return strobes[index].edge_index;
  end
  return EDGE_NEVER;
endfunction

function automatic longint last_fired();
  for (int index = strobes.size() - 1; index >= 0; index--) begin
    if (strobes[index].fire) return strobes[index].edge_index;
  end
  return -1;
endfunction

// Level of laser_arm_o after the edge, and the edge at which it took that level
function automatic bit arm_after(longint edge_index, output longint since);
  since = -1;
  for (int index = arm_edges.size() - 1; index >= 0; index--) begin
    if (arm_edges[index] <= edge_index) begin
      since = arm_edges[index];
      return arm_levels[index];
    end
  end
  return 0;
endfunction

// No fired strobe later than the limit after the input change, and the laser disarmed after the
// edge at which the fault is found
task automatic check_fault_reaction(string what, real input_tau, real strobe_limit,
                                    longint fault_edge);
  longint last = last_fired();
  longint since;
  bit     armed = arm_after(fault_edge, since);
  real    figure = real'(last) - input_tau;
  $display("kl_sc_tb: target fault %s: input changed at %.2f, last fired strobe %.2f cycles after it (limit %.2f), arm low after edge %0d (from edge %0d)",
           what, input_tau, figure, strobe_limit, fault_edge, since);
  if (last >= 0 && figure > strobe_limit) begin
    target_miss($sformatf("fault %s: fired strobe at edge %0d, %.2f cycles after the input", what,
                          last, figure));
  end
  if (armed) target_miss($sformatf("fault %s: laser still armed after edge %0d", what, fault_edge));
endtask

task automatic check_lock_time(longint enable_at, int lock_periods);
  longint first = first_fired_after(enable_at);
  int     allowed = ((lock_periods == 0) ? 1 : lock_periods) + 2;
  real    periods = real'(first - enable_at) / plant_period;
  if (first == EDGE_NEVER) begin
    target_miss($sformatf("lock: no fired strobe after ENABLE at edge %0d", enable_at));
    return;
  end
  $display("kl_sc_tb: target lock: first fired strobe %.3f periods after ENABLE (limit %0d, LOCK_PERIODS %0d)",
           periods, allowed, lock_periods);
  if (periods > real'(allowed)) target_miss($sformatf("lock: %.3f periods", periods));
endtask

// Each fired strobe against the edge at which the true phase equals its slot's phase, in the
// period nearest to it. The allowance grows with the phase times the change of the period.
task automatic check_phase_accuracy(longint from_edge, string what);
  longint phases[$];
  real    worst = 0.0;
  real    worst_excess = -1.0e9;
  longint worst_edge = -1;
  int     checked = 0;
  active_table().slot_phases(phases);
  foreach (strobes[index]) begin
    real    best = 1.0e18;
    real    allowance = 0.0;
    real    true_phase;
    longint number;
    if (!strobes[index].fire || strobes[index].edge_index < from_edge) continue;
    true_phase = mirror.phase_at(real'(strobes[index].edge_index));
    number = longint'($floor(true_phase));
    for (longint period = number - 1; period <= number + 1; period++) begin
      foreach (phases[slot]) begin
        real    fraction = real'(phases[slot]) / real'(PHASE_FULL);
        real    tau = mirror.time_of_phase(real'(period) + fraction);
        real    error = real'(strobes[index].edge_index) - $ceil(tau);
        real    change = mirror.period_of(period) - mirror.period_of(period - 1);
        if ((error < 0.0 ? -error : error) < (best < 0.0 ? -best : best)) begin
          best = error;
          allowance = 16.0 + fraction * ((change < 0.0) ? -change : change);
        end
      end
    end
    checked++;
    if ((best < 0.0 ? -best : best) - allowance > worst_excess) begin
      worst_excess = (best < 0.0 ? -best : best) - allowance;
      worst = best;
      worst_edge = strobes[index].edge_index;
    end
    if ((best < 0.0 ? -best : best) > allowance) begin
      target_miss($sformatf("phase %s: strobe at edge %0d is %.0f cycles off (allowance %.2f)", what,
                            strobes[index].edge_index, best, allowance));
    end
  end
  $display("kl_sc_tb: target phase %s: %0d fired strobes, worst %.0f cycles at edge %0d, %.2f cycles inside its allowance",
           what, checked, worst, worst_edge, -worst_excess);
  if (checked == 0) target_miss($sformatf("phase %s: no fired strobe", what));
endtask

// Common start of most tests: plant, settings, table in both banks, enable and lock
task automatic bring_up(sched_setup_t setup, kl_sc_table table_in, real lock_allowance);
  apply_setup(setup);
  load_both(table_in);
  write_reg(SC_IRQ_ENABLE, 32'h1ff);
  wait_cycles(rng.below(int'(plant_period)));
  enable_block();
  expect_lock(lock_allowance);
endtask

// Tests

// Lock through chatter and jitter, a blank too short for the chatter, a relock after a disable
task automatic test_lock();
  sched_setup_t setup;
  kl_sc_table table_in;
  bit reached;
  edge_limit = 64'd3_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(10.0e3, 20.0e3), 3.0, 3, 5.0, 0.0);
  setup = default_setup(plant_period);
  setup.lock_periods = 2 + rng.below(4);
  table_in = grid_table(plant_period, rng.range(900.0, 1500.0), 8 + rng.below(8), 8, 1);
  bring_up(setup, table_in, setup.lock_periods + 3);
  run_periods(3, 0.02);

  // A blank shorter than the chatter accepts its toggles, and those periods fail
  write_reg(SC_TRACK, {8'h00, 8'(setup.lock_periods), 16'd2});
  run_periods(3, 0.03);
  write_reg(SC_TRACK, {8'h00, 8'(setup.lock_periods), 16'(setup.blank)});
  fault_clear();
  expect_lock(setup.lock_periods + 3);
  run_periods(2, 0.02);

  disable_block();
  run_for(500 + rng.below(5000), 0.05);
  write_reg(SC_TRACK, {8'h00, 8'(rng.below(3)), 16'(20 + rng.below(200))});
  enable_block();
  wait_arm(1, 6, reached);
  run_periods(3, 0.02);
endtask

// Slow drift of the period in both directions, then a drift past T_JUMP
task automatic test_drift();
  sched_setup_t setup;
  real drift = rng.range(1.0e-4, 4.0e-4);
  edge_limit = 64'd2_500_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(9.0e3, 11.0e3), 2.0, 2, 3.0, drift);
  setup = default_setup(plant_period);
  setup.t_jump = int'(2.0 * drift * plant_period) + 16;
  setup.t_min = int'(plant_period * 0.9);
  setup.t_max = int'(plant_period * 1.1);
  bring_up(setup, grid_table(plant_period, 1100.0, 10, 16, 0), setup.lock_periods + 3);
  run_periods(10, 0.02);
  mirror.drift = -drift;
  run_periods(10, 0.02);

  // Four times T_JUMP per period
  mirror.drift = 4.0 * real'(setup.t_jump) / plant_period;
  run_periods(4, 0.03);
  mirror.drift = 0.0;
  run_periods(2, 0.02);
  fault_clear();
  expect_lock(setup.lock_periods + 3);
  run_periods(3, 0.02);
endtask

// Period jumps past T_JUMP, within it and out of range, and a duty fault
task automatic test_period_jump();
  sched_setup_t setup;
  real base;
  edge_limit = 64'd3_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(15.0e3, 20.0e3), 1.0, 1, 2.0, 0.0);
  base = plant_period;
  setup = default_setup(plant_period);
  setup.t_jump = 64;
  setup.duty_tol = 40;
  setup.t_min = int'(base * 0.9);
  setup.t_max = int'(base * 1.1);
  bring_up(setup, grid_table(plant_period, 1000.0, 6, 8, 0), setup.lock_periods + 3);
  run_periods(2, 0.02);

  // Past T_JUMP
  mirror.set_period(base + real'(setup.t_jump) * rng.range(1.5, 4.0) * (rng.chance(0.5) ? 1 : -1));
  run_periods(4, 0.05);
  fault_clear();
  expect_lock(setup.lock_periods + 4);
  run_periods(2, 0.02);

  // Within T_JUMP
  mirror.set_period(mirror.cursor_period + real'(setup.t_jump) * rng.range(0.2, 0.6));
  run_periods(4, 0.02);

  // Past T_MAX, a wrong duty, and back
  mirror.set_period(base * 1.15);
  run_periods(4, 0.05);
  mirror.set_period(base);
  fault_clear();
  run_periods(2, 0.03);
  expect_lock(setup.lock_periods + 4);
  mirror.duty = 0.5 + (real'(setup.duty_tol) + rng.range(8.0, 60.0)) / base;
  run_periods(3, 0.05);
  mirror.duty = 0.5;
  run_periods(1, 0.02);
  fault_clear();
  expect_lock(setup.lock_periods + 4);
  run_periods(2, 0.02);
endtask

// The mirror stops at a random phase: a stall after EDGE_TIMEOUT, with the pulses that the
// stopped mirror received held to the specification's figure
task automatic stall_round(sched_setup_t setup, bit check_target, int shift);
  int              index;
  kl_sc_crossing_t crossing;
  real             crossing_tau;
  longint          accepted;
  longint          fault_edge;
  longint          slot_edges[$];
  int              timeout = setup.edge_timeout;
  int              earlier = meter.stopped_pulses();
  int              received;
  real             window;
  int              by_spacing;
  int              by_credit;
  int              figure;

  wait_cycles(rng.below(int'(plant_period)));
  mirror.stop_now();
  index = mirror.last_crossing_before(mirror.stop_tau);
  crossing = mirror.crossings[index];
  crossing_tau = crossing.first_toggle;
  accepted = crossing.first_edge + 2;

  // EDGE_TIMEOUT moved so that the stall falls one edge before, at or after a slot of the walk
  predict_slots(longint'(edge_count) + 200, 1, slot_edges);
  if (check_target && slot_edges.size() > 0) begin
    timeout = int'(slot_edges[0] - accepted) + shift;
    write_reg(SC_EDGE_TIMEOUT, 32'(probe == "timeout" ? timeout + 1000 : timeout));
  end
  fault_edge = accepted + longint'(timeout);
  wait_edge(fault_edge + 2000);
  if (check_target) begin
    check_fault_reaction("stall", crossing_tau, real'(timeout) + 2.0, fault_edge);
  end

  // W = EDGE_TIMEOUT + 3 + D
  received = meter.stopped_pulses() - earlier;
  window = real'(timeout) + 3.0 + mirror.delay;
  by_spacing = int'($floor(window / real'(setup.slot_min < SLOT_MIN_FLOOR ?
                                          SLOT_MIN_FLOOR : setup.slot_min))) + 1;
  by_credit = int'($floor((real'(setup.global_cap) + real'(setup.global_refill) *
                           $ceil(window / real'(setup.refill_period))) / real'(setup.pulse_energy)));
  figure = (by_spacing < by_credit) ? by_spacing : by_credit;
  $display("kl_sc_tb: stopped mirror: %0d pulses in one direction, at most %0d", received, figure);
  if (received > figure) begin
    report_error($sformatf("the stopped mirror received %0d pulses, more than %0d", received,
                           figure));
  end
  write_reg(SC_EDGE_TIMEOUT, 32'(setup.edge_timeout));
  mirror.restart_now();
endtask

task automatic test_stall();
  sched_setup_t setup;
  bit reached;
  edge_limit = 64'd3_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(12.0e3, 20.0e3), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.edge_timeout = int'(plant_period * rng.range(0.55, 0.95));
  bring_up(setup, grid_table(plant_period, 900.0, 8, 8, 0), setup.lock_periods + 3);

  // Stalls one edge after a slot, at it and one edge before it. The last round runs on a field
  // credit of a few pulses, so that the stopped mirror's figure is set by the credit.
  for (int round = 0; round < 3; round++) begin
    run_periods(1 + rng.below(2), 0.02);
    stall_round(setup, 1, 1 - round);
    run_periods(2, 0.02);
    fault_clear();
    expect_lock(setup.lock_periods + 3);
    if (round == 1) begin
      disable_block();
      setup.edge_timeout = int'(plant_period * rng.range(0.55, 0.7));
      setup.global_cap = 3 * setup.pulse_energy;
      setup.global_refill = setup.pulse_energy;
      write_reg(SC_EDGE_TIMEOUT, 32'(setup.edge_timeout));
      write_reg(SC_GLOBAL_CAP, 32'(setup.global_cap));
      write_reg(SC_GLOBAL_REFILL, 32'(setup.global_refill));
      enable_block();
      expect_lock(setup.lock_periods + 3);
    end
  end

  // A stall while acquiring restarts the count
  disable_block();
  enable_block();
  run_periods(1.2, 0.02);
  stall_round(setup, 0, 0);
  run_periods(0.5, 0.02);
  wait_arm(1, setup.lock_periods + 4, reached);
  run_periods(2, 0.02);
endtask

// Mirror OK falls while Locked, while acquiring and while Off, and glitches for a few cycles
task automatic test_mirror_ok();
  sched_setup_t setup;
  edge_limit = 64'd3_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror(real'(16000 + rng.below(3000)), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  bring_up(setup, grid_table(plant_period, 880.0, 8, 8, 0), setup.lock_periods + 3);

  // Mirror OK first sampled three edges before a slot to one edge after it, so that the fault is
  // found one edge before the slot, at it, and one and two edges after it
  for (int round = 0; round < 4; round++) begin
    real    input_tau;
    longint fault_edge;
    longint slot_edge;
    longint ok_edge;
    run_periods(1 + rng.below(2), 0.02);
    await_slot(600, slot_edge);
    ok_edge = slot_edge - 3 + round;
    mirror.lose_amplitude_at_edge(ok_edge);
    wait_edge(ok_edge + 500);
    input_tau = real'(ok_edge) - DRIVE_LEAD;
    if (probe == "ok") input_tau -= 4.0;
    fault_edge = ok_edge + 2;
    check_fault_reaction("mirror OK", input_tau, 3.0, fault_edge);
    run_periods(0.5, 0.03);

    // A clear while OK is still low acquires nothing
    if (round == 1) fault_clear();
    mirror.restore_amplitude(rng.range(20.0, 400.0));
    run_periods(1, 0.02);
    fault_clear();
    expect_lock(setup.lock_periods + 3);
  end

  // The amplitude lost at a random time, with the driver's own reaction time
  mirror.lose_amplitude(rng.range(20.0, 400.0));
  run_periods(0.5, 0.03);
  mirror.restore_amplitude(rng.range(20.0, 400.0));
  run_periods(1, 0.02);
  fault_clear();
  expect_lock(setup.lock_periods + 3);

  // Glitches of one to three cycles while Locked and while acquiring
  for (int round = 0; round < 2; round++) begin
    longint low_edge = longint'(edge_count) + 10 + rng.below(2000);
    mirror.set_ok_at_edge(0, low_edge);
    mirror.set_ok_at_edge(1, low_edge + 1 + rng.below(3));
    run_periods(1, 0.02);
    fault_clear();
    run_periods(0.5, 0.02);
  end
  expect_lock(setup.lock_periods + 3);

  // OK low while Off
  disable_block();
  mirror.set_ok_at_edge(0, longint'(edge_count) + 20);
  run_for(3000, 0.05);
  mirror.set_ok_at_edge(1, longint'(edge_count) + 20);
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(1, 0.02);
endtask

// Caps of a few pulses with slow refills: denials, refills and the credits read back
task automatic test_energy();
  sched_setup_t setup;
  edge_limit = 64'd3_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(12.0e3, 20.0e3), 1.0, 1, 2.0, 0.0);
  setup = default_setup(plant_period);
  // Slots a few cycles late, so that jitter never lands a pulse before its segment
  setup.offset += 8;
  setup.region_cap = (2 + rng.below(4)) * setup.pulse_energy;
  setup.region_refill = setup.pulse_energy;
  setup.refill_period = 4000 + rng.below(16000);
  setup.global_cap = (6 + rng.below(6)) * setup.pulse_energy;
  setup.global_refill = 2 * setup.pulse_energy;
  // Four regions drawn from all 64
  begin
    kl_sc_table table_in = grid_table(plant_period, 850.0, 6 + rng.below(6), 4, 0);
    int regions[$];
    for (int region = 0; region < REGIONS; region++) regions.push_back(region);
    regions.shuffle();
    foreach (table_in.segments[index]) table_in.segments[index].region = regions[index % 3];
    table_in.segments[0].region = regions[3];
    bring_up(setup, table_in, setup.lock_periods + 3);
  end
  run_periods(6, 0.06);

  // Faster refills take effect at a rising edge
  write_reg(SC_REGION_REFILL, 32'(3 * setup.pulse_energy));
  write_reg(SC_GLOBAL_REFILL, 32'(8 * setup.pulse_energy));
  run_periods(4, 0.06);

  // Caps at 0 deny every slot, and a global cap below one pulse does too
  write_reg(SC_REGION_CAP, 32'h0);
  run_periods(2, 0.05);
  write_reg(SC_REGION_CAP, 32'(setup.region_cap));
  write_reg(SC_GLOBAL_CAP, 32'(setup.pulse_energy - 1));
  run_periods(2, 0.05);
  write_reg(SC_GLOBAL_CAP, 32'(setup.global_cap));
  run_periods(2, 0.05);

  // A refill period of 1 and 0 while Off: a tick at every edge
  disable_block();
  write_reg(SC_REFILL_PERIOD, 32'(rng.below(2)));
  write_reg(SC_REGION_REFILL, 32'h0);
  write_reg(SC_GLOBAL_REFILL, 32'h1);
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(3, 0.05);
endtask

// A cap lowered while Locked is clipped at the rising edge at which it takes effect (SR2)
task automatic test_cap_lower();
  sched_setup_t setup;
  kl_sc_table table_in;
  edge_limit = 64'd3_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(15.0e3, 20.0e3), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.region_cap = 8 * setup.pulse_energy;
  setup.region_refill = 8 * setup.pulse_energy;
  setup.global_cap = 4096 * setup.pulse_energy;
  setup.global_refill = 64 * setup.pulse_energy;
  table_in = grid_table(plant_period, 840.0, 3, 3, 0);
  bring_up(setup, table_in, setup.lock_periods + 3);
  for (int round = 0; round < 4; round++) begin
    longint rising;
    int     low = rng.below(3);
    run_periods(2, 0.02);

    // Cap and refill fall together at one rising edge while the region's credit is full, aimed
    // a few edges before it or written anywhere in the period
    if (probe == "cap") begin
      // The design keeps its cap, which is what a design that does not clip shows in the period
      // after the cap falls, while the meter is told of the lower cap
      await_rising(200, rising);
      meter.note_setting(SET_REGION_CAP, rising - 10, rising + 2, longint'(low * setup.pulse_energy));
      aim_write(rising - 8, SC_REGION_REFILL, 32'h0);
    end else if (round % 2 == 0) begin
      await_rising(200, rising);
      aim_write(rising - 8 - rng.below(40), SC_REGION_CAP, 32'(low * setup.pulse_energy));
    end else begin
      wait_cycles(rng.below(int'(plant_period) - 400));
      write_reg(SC_REGION_CAP, 32'(low * setup.pulse_energy));
    end
    write_reg(SC_REGION_REFILL, 32'h0);
    run_periods(3, 0.04);

    // The field's cap the same way, with the region's settings back
    await_rising(200, rising);
    aim_write(rising - 13 - rng.below(40), SC_GLOBAL_CAP,
              32'(setup.pulse_energy * (1 + rng.below(2))));
    write_reg(SC_GLOBAL_REFILL, 32'h0);
    write_reg(SC_REGION_CAP, 32'(setup.region_cap));
    write_reg(SC_REGION_REFILL, 32'(setup.region_refill));
    run_periods(3, 0.04);
    write_reg(SC_GLOBAL_CAP, 32'(setup.global_cap));
    write_reg(SC_GLOBAL_REFILL, 32'(setup.global_refill));
  end
  run_periods(2, 0.02);
endtask

// Slots near region edges at the largest span (SR4): each segment's last slot lies a chosen
// distance before the next segment, which has another region
task automatic test_region_edges();
  sched_setup_t setup;
  kl_sc_table   table_in = new();
  longint       distances[] = '{5, 50, 100, 200, 300, 340, 380, 399, 400, 401, 450, 600};
  longint       start;
  longint       step;
  int           segment = 0;
  int           crossed = 0;
  int           near = 0;
  edge_limit = 64'd4_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(9.5e3, 10.5e3), 0.0, 0, 0.0, 0.0);
  set_span(1024);
  setup = default_setup(plant_period);
  setup.slot_min = 1050;
  setup.frame_shots = 1;
  setup.region_cap = 2 * setup.pulse_energy;
  setup.region_refill = setup.pulse_energy;
  setup.refill_period = 8000 + rng.below(4000);
  setup.global_cap = 64 * setup.pulse_energy;
  setup.global_refill = 8 * setup.pulse_energy;

  // Segments of three slots 1,100 cycles apart, the last at the chosen distance before the next
  // segment's start, regions alternating over three
  step = phase_of(1100.0, plant_period);
  start = phase_of(60.0, plant_period);
  while (1) begin
    longint distance = distances[segment % distances.size()];
    longint next = start + 2 * step + phase_of(real'(distance), plant_period);
    if (next + 3 * step >= PHASE_FULL) break;
    table_in.add(start, step, segment % 3, 1);
    start = next;
    segment++;
  end
  table_in.add(start, 64'hff_ffff, segment % 3, 1);
  // A landing window of 0 makes the design charge one region per slot
  if (probe == "landing") setup.landing_window = 0;
  bring_up(setup, table_in, setup.lock_periods + 3);
  run_periods(24, 0.01);

  // Pulses that landed in another region than their slot's segment
  foreach (meter.pulses[index]) begin
    int segment_index;
    if (!meter.pulses[index].slot) continue;
    segment_index = table_in.segment_of(mirror.table_phase_at(real'(meter.pulses[index].edge_index)));
    near++;
    crossed += meter.pulses[index].region != table_in.segments[segment_index].region;
  end
  $display("kl_sc_tb: region edges: %0d slot pulses, %0d landed in the region after their slot's",
           near, crossed);
endtask

// SLOT_MIN written below its floor of 834 and around it (SR3)
task automatic test_slot_min_floor();
  sched_setup_t setup;
  kl_sc_table   table_in = new();
  int           values[] = '{0, 1, 416, 700, 833, 834, 835, 900, 1200, 65535};
  longint       step;
  edge_limit = 64'd4_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(15.0e3, 20.0e3), 1.0, 1, 2.0, 0.0);
  setup = default_setup(plant_period);
  setup.slot_min = rng.below(SLOT_MIN_FLOOR);

  // Slots 400 to 900 cycles apart
  step = phase_of(420.0, plant_period);
  table_in.add(phase_of(40.0, plant_period), step, 0, 1);
  table_in.add(PHASE_FULL / 3, phase_of(610.0, plant_period), 1, 1);
  table_in.add(2 * PHASE_FULL / 3, phase_of(835.0, plant_period), 2, 1);
  bring_up(setup, table_in, setup.lock_periods + 3);
  run_periods(2, 0.03);
  values.shuffle();
  foreach (values[index]) begin
    logic [31:0] data;
    write_reg(SC_SLOT_MIN, 32'(values[index]));
    read_reg(SC_SLOT_MIN, data);
    run_periods(2, 0.03);
  end

  // Below the floor while Off, then enabled again
  disable_block();
  write_reg(SC_SLOT_MIN, 32'(rng.below(SLOT_MIN_FLOOR)));
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(2, 0.03);
endtask

// Swaps while Off, while acquiring, in Fault, and while Locked one edge before, at and after an
// accepted rising edge, a second request while one is pending, and a table write at the swap
task automatic test_swap();
  sched_setup_t setup;
  kl_sc_table   first_table;
  kl_sc_table   second_table;
  edge_limit = 64'd4_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror(real'(16000 + rng.below(1000)), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  first_table = grid_table(plant_period, 900.0, 6, 6, 0);
  second_table = first_table.copy();
  foreach (second_table.segments[index]) begin
    if (index + 1 < second_table.size()) second_table.segments[index].step = phase_of(1700.0, plant_period);
    second_table.segments[index].fire = (index % 3 != 1);
  end
  apply_setup(setup);
  load_both(first_table);
  load_idle(second_table);
  write_reg(SC_CTRL, ctrl_word(0, 0, 1));
  load_idle(first_table);
  write_reg(SC_IRQ_ENABLE, 32'h1ff);

  // While acquiring
  enable_block();
  run_periods(0.5, 0.02);
  write_reg(SC_CTRL, ctrl_word(1, 0, 1));
  expect_lock(setup.lock_periods + 3);
  run_periods(1, 0.02);

  // Locked: at an accepted rising edge, one before it, one after it, anywhere with a second
  // request, and with a table write at the edge of the swap
  for (int round = 0; round < 5; round++) begin
    longint rising;
    await_rising(40, rising);
    case (round)
      0: aim_write(rising, SC_CTRL, ctrl_word(1, 0, 1));
      1: aim_write(rising - 1, SC_CTRL, ctrl_word(1, 0, 1));
      2: aim_write(rising + 1, SC_CTRL, ctrl_word(1, 0, 1));
      3: begin
        write_reg(SC_CTRL, ctrl_word(1, 0, 1));
        wait_cycles(rng.below(2000));
        write_reg(SC_CTRL, ctrl_word(1, 0, 1));
      end
      default: begin
        // The write lands in the bank that was idle before the edge, which then becomes active
        kl_sc_table idle_table = banks[1-active_bank];
        int entry = rng.below(idle_table.size() - 1);
        write_reg(SC_CTRL, ctrl_word(1, 0, 1));
        await_rising(40, rising);
        aim_write(rising - 3, 12'(SC_SEG_BASE + 8 * entry), idle_table.lo_word(entry));
        aim_write(rising, 12'(SC_SEG_BASE + 8 * entry + 4),
                  {8'h00, 24'(phase_of(1300.0, plant_period))});
      end
    endcase
    run_periods(2, 0.02);
    load_idle((round % 2 == 0) ? second_table : first_table);
  end

  // In Fault, after a mirror OK glitch
  mirror.set_ok_at_edge(0, longint'(edge_count) + 40);
  mirror.set_ok_at_edge(1, longint'(edge_count) + 44);
  run_for(400, 0.0);
  write_reg(SC_CTRL, ctrl_word(1, 0, 1));
  run_periods(1, 0.02);
  fault_clear();
  expect_lock(setup.lock_periods + 3);
  run_periods(2, 0.02);
endtask

// Late slots, spacing skips and walks cut short by the next rising edge
task automatic test_skips();
  sched_setup_t setup;
  kl_sc_table   table_in = new();
  edge_limit = 64'd3_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(15.0e3, 20.0e3), 1.0, 1, 2.0, 0.0);
  setup = default_setup(plant_period);
  setup.t_jump = int'(plant_period * 0.008) + 16;

  // Slots 10 cycles apart from phase 0 are late, slots 500 apart are spacing skips, slots 900
  // apart fire, and the last slot lies just before the next rising edge
  table_in.add(0, phase_of(10.0, plant_period), 0, 1);
  table_in.add(phase_of(300.0, plant_period), phase_of(500.0, plant_period), 1, 1);
  // The last slot of segment 2 lies 1,000 cycles before the single slot of segment 3, so that
  // this one is never a spacing skip
  begin
    int rest = int'((plant_period - 1060.0 - plant_period / 3.0) / 1100.0);
    table_in.add(phase_of(plant_period - 1060.0 - 1100.0 * real'(rest), plant_period),
                 phase_of(1100.0, plant_period), 2, 1);
  end
  table_in.add(PHASE_FULL - phase_of(60.0, plant_period), 0, 3, 1);
  bring_up(setup, table_in, setup.lock_periods + 3);
  run_periods(3, 0.03);

  // A shrinking period leaves the last slot past the next rising edge
  mirror.drift = -0.006;
  run_periods(3, 0.03);
  mirror.drift = 0.0;
  run_periods(1, 0.02);
  fault_clear();
  expect_lock(setup.lock_periods + 3);

  // A positive OFFSET pushes the last slots past the next rising edge
  write_reg(SC_OFFSET, 32'(200 + rng.below(400)));
  run_periods(3, 0.03);
  write_reg(SC_OFFSET, 32'(-80 - rng.below(100)) & 32'hffff);
  run_periods(3, 0.03);
  write_reg(SC_OFFSET, 32'(setup.offset) & 32'hffff);
  run_periods(1, 0.02);
endtask

// Waits for a fired strobe after which a group is partly filled
task automatic wait_partial_group(real periods);
  longint stop_edge = longint'(edge_count) + longint'(periods * plant_period);
  int     seen = strobes.size();
  while (longint'(edge_count) < stop_edge) begin
    @(negedge clk);
    if (strobes.size() != seen) begin
      seen = strobes.size();
      if (strobes[$].fire && group_fill != 0) return;
    end
  end
  report_error($sformatf("no partly filled group by edge %0d", edge_count));
endtask

// Reads and pops every entry of the frame log
task automatic drain_log();
  logic [31:0] data;
  repeat (LOG_DEPTH + 1) begin
    read_reg(SC_LOG_PHASE, data);
    if (!data[31]) break;
    read_reg(SC_LOG_GROUP, data);
    read_reg(SC_LOG_COUNTS, data);
    write_reg(SC_CTRL, ctrl_word(enabled, 0, 0, 0, 1));
  end
endtask

// Group completions after a segment with FIRE clear, after a fault and after ENABLE cleared
task automatic test_completion();
  sched_setup_t setup;
  edge_limit = 64'd4_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(8.0e3, 12.0e3), 1.0, 1, 2.0, 0.0);
  setup = default_setup(plant_period);
  setup.frame_shots = 5 + rng.below(9);
  bring_up(setup, grid_table(plant_period, 950.0, 12, 8, 1), setup.lock_periods + 3);
  for (int round = 0; round < 3; round++) begin
    run_periods(1.5, 0.05);
    for (int pop = 0; pop < 4; pop++) begin
      logic [31:0] data;
      read_reg(SC_LOG_GROUP, data);
      read_reg(SC_LOG_PHASE, data);
      read_reg(SC_LOG_COUNTS, data);
      write_reg(SC_CTRL, ctrl_word(1, 0, 0, 0, 1));
    end
  end

  // A fault in the middle of a group, then a disable in the middle of one, each found a few
  // edges after a fired strobe that leaves its group partly filled
  for (int round = 0; round < 2; round++) begin
    drain_log();
    wait_partial_group(4);
    mirror.set_ok_at_edge(0, longint'(edge_count) + 4 + rng.below(200));
    mirror.set_ok_at_edge(1, longint'(edge_count) + 240);
    run_for(2000, 0.05);

    // SLOT_MIN changed while the completion runs in Fault
    write_reg(SC_SLOT_MIN, 32'(SLOT_MIN_FLOOR + rng.below(600)));
    run_for(longint'(setup.frame_shots) * 1500, 0.05);
    drain_log();
    fault_clear();
    expect_lock(setup.lock_periods + 3);
    wait_partial_group(4);
    disable_block();
    run_for(longint'(setup.frame_shots) * 1500, 0.05);
    drain_log();
    setup.frame_shots = 2 + rng.below(12);
    write_reg(SC_FRAME_SHOTS, 32'(setup.frame_shots));
    enable_block();
    expect_lock(setup.lock_periods + 3);
    run_periods(1, 0.05);
  end

  // FRAME_SHOTS 0 acts as 1
  disable_block();
  write_reg(SC_FRAME_SHOTS, 32'h0);
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(1, 0.03);
  drain_log();
endtask

// The frame log fills and overflows, pops meet pushes, reads meet pushes, pops of an empty log
task automatic test_log_overflow();
  sched_setup_t setup;
  edge_limit = 64'd3_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror(real'(16000 + rng.below(1000)), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.frame_shots = 1 + rng.below(3);
  bring_up(setup, grid_table(plant_period, 1000.0, 6, 6, 0), setup.lock_periods + 3);
  run_periods(3, 0.05);

  // Pops and reads aimed at strobes, which push an entry each when a group holds one strobe
  write_reg(SC_FRAME_SHOTS, 32'h1);
  run_periods(1, 0.02);
  for (int round = 0; round < 12; round++) begin
    longint slot_edge;
    await_slot(40, slot_edge);
    if (round % 3 == 2) aim_read(slot_edge, (round % 2 == 0) ? SC_LOG_GROUP : SC_LOG_COUNTS);
    else aim_write(slot_edge + ((round % 4 == 3) ? 1 : 0), SC_CTRL, ctrl_word(1, 0, 0, 0, 1));
    run_for(200 + rng.below(3000), 0.05);
  end

  // Empty the log and pop more
  repeat (20) begin
    logic [31:0] data;
    read_reg(SC_LOG_GROUP, data);
    read_reg(SC_LOG_PHASE, data);
    write_reg(SC_CTRL, ctrl_word(1, 0, 0, 0, 1));
  end
  disable_block();
  run_for(3000, 0.05);
  repeat (3) write_reg(SC_CTRL, ctrl_word(0, 0, 0, 0, 1));
  read_all();
  write_reg(SC_CTRL, ctrl_word(0, 0, 0, 1));
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(2, 0.03);
endtask

// Missing pulses, pulses with no slot while Locked, acquiring and Off, and toggles aimed at the
// end of a window and at the next fired strobe
task automatic test_emissions();
  sched_setup_t setup;
  bit           reached;
  longint       spacing;
  edge_limit = 64'd4_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror(real'(16000 + rng.below(1000)), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  laser.latency = rng.range(3.0, 12.0);
  bring_up(setup, grid_table(plant_period, 1000.0, 6, 6, 0), setup.lock_periods + 3);
  spacing = (phase_of(1000.0, plant_period) * longint'(plant_period)) >> 24;

  // Missing pulses count and are never refunded
  laser.miss_chance = 0.2;
  run_periods(3, 0.05);
  laser.miss_chance = 0.0;

  // A pulse with no slot while Locked is a fault
  for (int round = 0; round < 3; round++) begin
    wait_cycles(rng.below(int'(plant_period)));
    laser.extra(now_cycles() + rng.range(1.0, 50.0));
    run_periods(0.5, 0.05);
    fault_clear();
    expect_lock(setup.lock_periods + 3);
  end

  // While acquiring and while Off it is counted and charged only
  disable_block();
  laser.extra(now_cycles() + 20.0);
  run_for(2000, 0.05);
  enable_block();
  laser.extra(now_cycles() + 20.0);
  expect_lock(setup.lock_periods + 3);

  // A window that ends at 200 edges: toggles seen at its last edge and one edge after it
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'd200});
  run_periods(1, 0.02);
  for (int round = 0; round < 4; round++) begin
    longint slot_edge;
    await_slot(60, slot_edge);
    laser.aim(slot_edge, slot_edge + 200 + (round % 2));
    run_periods(0.3, 0.02);
    if (round % 2 == 1) begin
      fault_clear();
      expect_lock(setup.lock_periods + 3);
    end
  end

  // A window longer than the slot spacing: the toggle of a shot seen at the next fired strobe
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'd4000});
  run_periods(1, 0.02);
  for (int round = 0; round < 4; round++) begin
    longint slot_edges[$];
    await_slots(60, 2, slot_edges);
    laser.aim(slot_edges[0], slot_edges[1] - (round % 2));
    run_periods(0.3, 0.02);
  end

  // A pulse with no slot seen at a fired strobe's edge while Locked
  for (int round = 0; round < 2; round++) begin
    longint slot_edge;
    await_slot(60, slot_edge);
    laser.extra_seen_at(slot_edge + round);
    run_periods(0.5, 0.02);
    fault_clear();
    expect_lock(setup.lock_periods + 3);
  end

  // EMIT_WINDOW 0 acts as 1, so every emission is unexpected
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 16'h0000});
  run_periods(1.5, 0.03);
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'(setup.emit_window)});
  run_periods(0.5, 0.02);
  fault_clear();
  wait_arm(1, setup.lock_periods + 3, reached);
  run_periods(1, 0.03);
endtask

// Resets of kl_sched alone in mid-traffic, each followed by an access at the first edge after it
// or by one whose access phase spans the end of reset
task automatic test_reset_mid();
  sched_setup_t setup;
  kl_sc_table   table_in;
  edge_limit = 64'd4_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(15.0e3, 20.0e3), 1.0, 1, 2.0, 0.0);
  setup = default_setup(plant_period);
  setup.frame_shots = 3 + rng.below(8);
  table_in = grid_table(plant_period, 900.0, 8, 8, 1);
  bring_up(setup, table_in, setup.lock_periods + 3);
  for (int round = 0; round < 6; round++) begin
    bit write = rng.chance(0.5);
    logic [11:0] address = write ? SC_CTRL : readable_address();
    run_periods(0.3 + rng.range(0.0, 1.5), 0.05);
    reset_block(1 + rng.below(6), round % 3, write, address, write ? ctrl_word(0) : 32'h0);

    // An unexpected pulse before any fired strobe since the reset charges the field only
    if (round == 2) laser.extra_seen_at(longint'(edge_count) + 8);
    run_for(10 + rng.below(200), 0.1);
    apply_setup(setup);
    write_reg(SC_IRQ_ENABLE, 32'h1ff);
    if (round == 3) load_both(table_in);
    enable_block();
    expect_lock(setup.lock_periods + 3);
  end

  // A reset while Off and while a completion runs after a disable
  disable_block();
  run_for(300, 0.05);
  reset_block(2, 1, 0, SC_STATUS, 32'h0);
  apply_setup(setup);
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(0.7, 0.02);
  disable_block();
  wait_cycles(rng.below(3000));
  reset_block(3, 2, 1, SC_IRQ_ENABLE, 32'h1ff);
  apply_setup(setup);
  enable_block();
  expect_lock(setup.lock_periods + 3);
  run_periods(1, 0.03);
endtask

// The requests that meet at one edge, as the specification lists them
task automatic test_collisions();
  sched_setup_t setup;
  kl_sc_table   table_in;
  longint       phases[$];
  longint       slot_edge;
  bit           reached;
  edge_limit = 64'd6_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror(real'(16000 + rng.below(1000)), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.frame_shots = 1;
  table_in = grid_table(plant_period, 1000.0, 6, 6, 0);
  bring_up(setup, table_in, setup.lock_periods + 3);
  run_periods(1, 0.02);

  // A slot's edge and a fault found at it
  for (int round = 0; round < 3; round++) begin
    await_slot(60, slot_edge);
    mirror.set_ok_at_edge(0, slot_edge - 3 + round);
    mirror.set_ok_at_edge(1, slot_edge + 20);
    run_periods(0.3, 0.02);
    fault_clear();
    expect_lock(setup.lock_periods + 3);
  end

  // ENABLE cleared at a slot's edge
  for (int round = 0; round < 2; round++) begin
    await_slot(60, slot_edge);
    aim_write(slot_edge + round, SC_CTRL, ctrl_word(0));
    run_for(2000, 0.05);
    enable_block();
    expect_lock(setup.lock_periods + 3);
  end

  // Pops, reads, STAT_CLEAR and W1C at strobes, each of which pushes a log entry
  for (int round = 0; round < 8; round++) begin
    await_slot(60, slot_edge);
    case (round % 4)
      0: aim_write(slot_edge, SC_CTRL, ctrl_word(1, 0, 0, 0, 1));
      1: aim_read(slot_edge, SC_LOG_GROUP);
      2: aim_write(slot_edge, SC_CTRL, ctrl_word(1, 0, 0, 1));
      default: aim_write(slot_edge, SC_IRQ_STATUS, 32'h1ff);
    endcase
    run_for(300, 0.05);
  end

  // Denied slots with W1C at their edges
  write_reg(SC_REGION_CAP, 32'h0);
  run_periods(1, 0.02);
  for (int round = 0; round < 3; round++) begin
    await_slot(60, slot_edge);
    aim_write(slot_edge, SC_IRQ_STATUS, 32'h1ff);
    run_for(300, 0.05);
  end
  write_reg(SC_REGION_CAP, 32'(setup.region_cap));

  // A cap write that takes effect at an accepted rising edge, with an unexpected emission there
  for (int round = 0; round < 3; round++) begin
    longint rising;
    await_rising(60, rising);
    aim_write(rising - 1 + round, SC_REGION_CAP, 32'(setup.pulse_energy * (round + 1)));
    if (round == 1) laser.extra_seen_at(rising);
    run_periods(1.2, 0.02);
    if (round == 1) begin
      fault_clear();
      expect_lock(setup.lock_periods + 3);
    end
  end
  write_reg(SC_REGION_CAP, 32'(setup.region_cap));

  // An emission at the edge that closes its window, and one at the next fired strobe
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'd300});
  run_periods(1, 0.02);
  await_slot(60, slot_edge);
  laser.aim(slot_edge, slot_edge + 300);
  run_periods(0.5, 0.02);
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'd4000});
  run_periods(1, 0.02);
  for (int round = 0; round < 2; round++) begin
    longint slot_edges[$];
    await_slots(60, 2, slot_edges);
    laser.aim(slot_edges[0], slot_edges[1] + round);
    run_periods(0.4, 0.02);
  end
  write_reg(SC_WINDOWS, {4'h0, 12'(setup.landing_window), 4'h0, 12'(setup.emit_window)});
  run_periods(0.5, 0.02);
  fault_clear();
  wait_arm(1, setup.lock_periods + 3, reached);

  // An unexpected emission at a fired slot's edge
  await_slot(60, slot_edge);
  laser.extra_seen_at(slot_edge);
  run_periods(0.5, 0.02);
  fault_clear();
  expect_lock(setup.lock_periods + 3);

  // SWAP at an accepted rising edge
  load_idle(table_in);
  begin
    longint rising;
    await_rising(60, rising);
    aim_write(rising, SC_CTRL, ctrl_word(1, 0, 1));
  end
  run_periods(1.5, 0.02);

  // A slot's edge at an accepted rising edge, one before and one after it: the last slot moves
  // by OFFSET onto the next period's rising edge
  table_in.slot_phases(phases);
  for (int round = 0; round < 3; round++) begin
    longint period = longint'($floor(plant_period));
    longint last_phase = phases[$];
    longint shift = period - ((last_phase * period) >> 24) - 1 + round;
    write_reg(SC_OFFSET, 32'(shift) & 32'hffff);
    run_periods(2, 0.02);
  end
  write_reg(SC_OFFSET, 32'(setup.offset) & 32'hffff);
  run_periods(1, 0.02);

  // A refill tick at every edge while charges come
  disable_block();
  write_reg(SC_REFILL_PERIOD, 32'h1);
  write_reg(SC_REGION_REFILL, 32'h0);
  write_reg(SC_GLOBAL_REFILL, 32'h0);
  write_reg(SC_REGION_CAP, 32'(3 * setup.pulse_energy));
  enable_block();
  expect_lock(setup.lock_periods + 3);
  write_reg(SC_REGION_REFILL, 32'h1);
  write_reg(SC_GLOBAL_REFILL, 32'h1);
  run_periods(2, 0.03);

  // Unmapped, read-only, partial-strobe and unaligned accesses
  for (int round = 0; round < 24; round++) begin
    logic [11:0] picks[] = '{12'h038, 12'h068, 12'h0ac, 12'h0cc, 12'h0e4, 12'h200, 12'h7fc,
                             SC_STATUS, SC_PERIOD, SC_STROBE_COUNT, SC_LOG_GROUP, SC_GLOBAL_CREDIT,
                             12'h102, 12'h009, SC_IRQ_ENABLE};
    logic [11:0] address = picks[rng.below(picks.size())];
    logic [31:0] data;
    bit slverr;
    longint done_edge;
    logic [3:0] strobe_bits = (rng.below(3) == 0) ? 4'(rng.below(15)) : 4'hf;
    if (address == SC_IRQ_ENABLE || rng.chance(0.5)) begin
      access(1'b1, address, 32'(rng.next()) & 32'h1ff, strobe_bits, 3'(rng.below(8)), data, slverr,
             done_edge);
    end else begin
      access(1'b0, address, '0, 4'h0, 3'(rng.below(8)), data, slverr, done_edge);
    end
  end
  write_reg(SC_IRQ_ENABLE, 32'h1ff);
  run_periods(1, 0.03);
endtask

// Target: slots spaced at SLOT_MIN with credit to spare all fire, with no skip of any kind
task automatic throughput_round(int slot_min, int span_ns);
  kl_sc_table  table_in;
  longint      edges[$];
  longint      from_edge;
  int          expected = 0;
  int          fired = 0;
  int          others = 0;
  int          periods = 0;
  int          closest = 1 << 30;
  int          widest = 0;
  longint      previous = -1;
  int          skips = 0;
  logic [31:0] data;
  int          per_walk;

  set_span(span_ns);
  table_in = grid_table(plant_period, real'(slot_min), 4 + rng.below(8), 16, 0);
  foreach (table_in.segments[index]) table_in.segments[index].region = index % REGIONS;
  per_walk = table_slot_count(table_in);

  // A completion started by the disable runs out before the walks are counted
  disable_block();
  run_for(longint'(written.frame_shots) * 1100 + 2000, 0.0);
  write_reg(SC_SLOT_MIN, 32'((probe == "slot_min") ? slot_min + 2 : slot_min));
  load_both(table_in);
  write_reg(SC_CTRL, ctrl_word(0, 0, 0, 1));
  enable_block();
  expect_lock(written.lock_periods + 3);
  from_edge = longint'(edge_count);
  run_periods(3.2, 0.0);

  // Every full walk after the lock
  accepted_rising(edges);
  for (int index = 0; index + 1 < edges.size(); index++) begin
    int walk_fired = 0;
    if (edges[index] < from_edge || edges[index+1] > longint'(edge_count) - 8) continue;
    periods++;
    expected += per_walk;
    foreach (strobes[slot]) begin
      if (strobes[slot].edge_index <= edges[index] || strobes[slot].edge_index >= edges[index+1]) continue;
      if (strobes[slot].fire) begin
        walk_fired++;
        if (previous >= 0 && strobes[slot].edge_index - previous < closest) closest = int'(strobes[slot].edge_index - previous);
        if (previous >= 0 && strobes[slot].edge_index - previous > widest && walk_fired > 1) widest = int'(strobes[slot].edge_index - previous);
        previous = strobes[slot].edge_index;
      end else others++;
    end
    fired += walk_fired;
  end
  for (int address = SC_LATE_COUNT; address <= SC_MISSED_COUNT; address += 4) begin
    read_reg(12'(address), data);
    skips += int'(data[15:0]);
  end
  read_reg(SC_DENIED_COUNT, data);
  others += int'(data[15:0]);
  $display("kl_sc_tb: target throughput at SLOT_MIN %0d: %0d walks, %0d of %0d slots fired, spacing %0d to %0d, %0d skips, %0d denied or fill strobes",
           slot_min, periods, fired, expected, closest, widest, skips, others);
  if (periods < 2 || fired != expected || skips != 0 || others != 0 || closest < slot_min) begin
    target_miss($sformatf("throughput at SLOT_MIN %0d: %0d of %0d slots fired, %0d skips, %0d others",
                          slot_min, fired, expected, skips, others));
  end
endtask

task automatic test_throughput();
  sched_setup_t setup;
  real rates[] = '{2.0e3, 5.0e3, 10.0e3, 20.0e3};
  edge_limit = 64'd8_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror($floor(333.0e6 / rates[(seed - 1) % 4]), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.lock_periods = 1;
  setup.frame_shots = 64;
  setup.region_cap = 1024 * setup.pulse_energy;
  setup.region_refill = 16 * setup.pulse_energy;
  setup.global_cap = 4096 * setup.pulse_energy;
  setup.global_refill = 64 * setup.pulse_energy;
  apply_setup(setup);
  write_reg(SC_IRQ_ENABLE, 32'h1ff);
  throughput_round(SLOT_MIN_FLOOR, 256);
  throughput_round(1050, 1024);
endtask

// Target: phase accuracy with a drifting, jittered and chattering mirror
task automatic phase_run(real rate_hz, string what);
  sched_setup_t setup;
  kl_sc_table   table_in;
  longint       lock_edge;
  real          period = 333.0e6 / rate_hz * rng.range(0.998, 1.002);
  mirror.delay = rng.range(2.0, 8.0);

  // The first rising edge comes soon after ENABLE, to keep the 50 Hz run short
  plant_period = period;
  mirror.jitter = 2.0;
  mirror.chatter_pairs = 2;
  mirror.chatter_span = 2.0;
  mirror.drift = rng.chance(0.5) ? 1.0e-5 : -1.0e-5;
  mirror.start(period, 0.97);
  $fwrite(scene_fd, "cfg mirror %.3f delay %.3f jitter 2 chatter 2 2 drift %.3g\n", period,
          mirror.delay, mirror.drift);
  setup = default_setup(period);
  setup.lock_periods = (rate_hz < 100.0) ? 1 : 2;
  setup.offset = -(int'($floor(mirror.delay + 0.5)) + SYNC_EDGES) + ((probe == "offset") ? 20 : 0);
  setup.t_jump = int'(period * 2.0e-5) + 24;
  setup.edge_timeout = int'(period * 0.75);
  setup.region_cap = 4096 * setup.pulse_energy;
  setup.global_cap = 16384 * setup.pulse_energy;
  table_in = grid_table(period, (rate_hz < 100.0) ? period / 61.0 : period / 31.0, 10, 8, 0);
  apply_setup(setup);
  load_both(table_in);
  write_reg(SC_IRQ_ENABLE, 32'h1ff);
  enable_block();
  expect_lock(setup.lock_periods + 2);
  lock_edge = longint'(edge_count);
  run_periods((rate_hz < 100.0) ? 1.05 : 4.0, (rate_hz < 100.0) ? 0.0001 : 0.01);
  check_phase_accuracy(lock_edge - longint'(period), what);
endtask

task automatic test_phase();
  edge_limit = 64'd3_000_000;
  phase_run(2.0e3, "2 kHz");
endtask

task automatic test_phase50();
  edge_limit = 64'd30_000_000;
  phase_run(50.0, "50 Hz");
endtask

// Target: a clean mirror fires within LOCK_PERIODS + 2 periods of ENABLE
task automatic test_lock_time();
  sched_setup_t setup;
  real rates[] = '{20.0e3, 10.0e3, 5.0e3, 2.0e3};
  edge_limit = 64'd8_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(333.0e6 / rates[(seed - 1) % 4] * rng.range(0.95, 1.05), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.lock_periods = 1 + rng.below((plant_period > 100000.0) ? 3 : 6);
  apply_setup(setup);
  if (probe == "lock") write_reg(SC_TRACK, {8'h00, 8'(setup.lock_periods + 2), 16'(setup.blank)});
  load_both(grid_table(plant_period, 900.0, 8, 8, 0));
  write_reg(SC_IRQ_ENABLE, 32'h1ff);
  for (int round = 0; round < 3; round++) begin
    longint enable_at;
    wait_cycles(rng.below(int'(plant_period)));
    enable_block();
    enable_at = enable_edge;
    run_periods(real'(setup.lock_periods) + 2.5, 0.005);
    check_lock_time(enable_at, setup.lock_periods);
    disable_block();
    run_for(4000, 0.01);
    setup.lock_periods = rng.below(5);
    write_reg(SC_TRACK, {8'h00, 8'(setup.lock_periods + ((probe == "lock") ? 2 : 0)), 16'(setup.blank)});
  end
endtask

// Runs of one to three slots, each ended by a segment with FIRE clear and followed by a segment
// whose first slot lies a gap after the run's last slot, so that the group completion started
// by the segment with FIRE clear meets that segment's slots. Some gaps are whole multiples of
// SLOT_MIN, which puts slots at or next to the completion's strobes.
function automatic kl_sc_table overlap_table(real period, int slot_min);
  kl_sc_table table_out = new();
  real        at = 40.0;
  int         region = rng.below(REGIONS);
  while (1) begin
    int  run = 1 + rng.below(3);
    real gap = rng.chance(0.5) ? real'(slot_min * (1 + rng.below(3))) + rng.range(-1.5, 1.5) :
                                 rng.range(real'(slot_min) + 6.0, 3.3 * real'(slot_min));
    real step = rng.range(real'(slot_min), 1.4 * real'(slot_min));
    int  slots = 5 + rng.below(5);
    real last = at + 1000.0 * real'(run - 1);
    real finish = last + gap + step * real'(slots - 1);
    if (finish + 2000.0 > period) break;
    table_out.add(phase_of(at, period), phase_of(1000.0, period), region, 1);
    table_out.add(phase_of(last + 100.0, period), 0, (region + 1) % REGIONS, 0);
    table_out.add(phase_of(last + gap, period), phase_of(step, period), (region + 2) % REGIONS, 1);
    at = finish + 1000.0;
    region = (region + 3) % REGIONS;
  end

  // The walk ends with FIRE clear, so its last group completes before the next walk
  table_out.add(phase_of(at - 500.0, period), 0, region, 0);
  return table_out;
endfunction

// Segments after one with FIRE clear in which a slot had no fired strobe at its edge, with a
// strobe of fire low within SLOT_MIN of that edge, and a later slot fired at its own edge
function automatic int overlaps_met(kl_sc_table table_in, longint from_edge, int slot_min);
  longint edges[$];
  longint low_edges[$];
  bit     fired_at[longint];
  int     met = 0;
  foreach (strobes[index]) begin
    if (strobes[index].fire) fired_at[strobes[index].edge_index] = 1;
    else low_edges.push_back(strobes[index].edge_index);
  end
  accepted_rising(edges);
  for (int index = 1; index + 1 < edges.size(); index++) begin
    longint rise = edges[index];
    longint period = rise - edges[index-1];
    if (rise < from_edge || edges[index+1] > longint'(edge_count)) continue;
    for (int segment = 1; segment < table_in.size(); segment++) begin
      longint phase = table_in.segments[segment].start;
      bit     skipped = 0;
      if (!table_in.segments[segment].fire || table_in.segments[segment-1].fire) continue;
      while (phase < table_in.bound(segment)) begin
        longint slot_edge = rise + longint'(written.offset) + ((phase * period) >> 24);
        if (fired_at.exists(slot_edge)) begin
          met += skipped;
          break;
        end
        foreach (low_edges[low]) begin
          longint distance = low_edges[low] - slot_edge;
          if (distance < 0) distance = -distance;
          if (distance < longint'(slot_min)) skipped = 1;
        end
        phase += table_in.segments[segment].step;
      end
    end
  end
  return met;
endfunction

// Waits for a fired strobe at the last slot of a run, the slot before a segment with FIRE clear,
// whose step is then ready 16 edges later. Returns the strobe's edge.
task automatic await_run_end(kl_sc_table table_in, output longint slot_edge);
  int seen = strobes.size();
  repeat (64) begin
    longint edges[$];
    longint stop_edge = longint'(edge_count) + longint'(plant_period);
    while (longint'(edge_count) < stop_edge) begin
      @(negedge clk);
      if (strobes.size() != seen) break;
    end
    seen = strobes.size();
    if (seen == 0 || !strobes[$].fire) continue;
    slot_edge = strobes[$].edge_index;
    accepted_rising(edges);
    for (int index = edges.size() - 1; index > 0; index--) begin
      longint period = edges[index] - edges[index-1];
      if (edges[index] >= slot_edge) continue;
      for (int segment = 0; segment + 1 < table_in.size(); segment++) begin
        longint phase = table_in.segments[segment].start;
        if (!table_in.segments[segment].fire || table_in.segments[segment+1].fire) continue;
        while (table_in.segments[segment].step != 0 &&
               phase + table_in.segments[segment].step < table_in.bound(segment)) begin
          phase += table_in.segments[segment].step;
        end
        if (edges[index] + longint'(written.offset) + ((phase * period) >> 24) == slot_edge) return;
      end
      break;
    end
  end
  $fatal(1, "no fired strobe at the end of a run by edge %0d", edge_count);
endtask

// Group completions over the slots of the segment after the one that started them: the slots
// that come while the completion runs are skipped at their edges, and the later ones strobe
task automatic test_completion_overlap();
  sched_setup_t setup;
  int           total = 0;
  edge_limit = 64'd4_000_000;
  mirror.delay = rng.range(2.0, 8.0);
  start_mirror(pick_rate(4.5e3, 5.5e3), 1.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.lock_periods = 1;
  setup.region_cap = 128 * setup.pulse_energy;
  setup.region_refill = 16 * setup.pulse_energy;
  setup.global_cap = 1024 * setup.pulse_energy;
  setup.global_refill = 64 * setup.pulse_energy;
  apply_setup(setup);
  write_reg(SC_IRQ_ENABLE, 32'h1ff);

  // Groups of 3 to 6 at SLOT_MIN 834 and above it, then groups long enough for a completion to
  // run into the next walk
  for (int round = 0; round < 3; round++) begin
    kl_sc_table table_in;
    longint     from_edge;
    int         met;
    int         slot_min = (round == 1) ? 900 + rng.below(200) : SLOT_MIN_FLOOR;
    int         frame_shots = (round == 2) ? 10 + rng.below(10) : 3 + rng.below(4);
    if (round > 0) begin
      disable_block();
      run_for(longint'(written.frame_shots) * 1400 + 2000, 0.02);
    end
    table_in = overlap_table(plant_period, slot_min);
    write_reg(SC_SLOT_MIN, 32'(slot_min));
    write_reg(SC_FRAME_SHOTS, 32'(frame_shots));
    load_both(table_in);
    enable_block();
    expect_lock(setup.lock_periods + 3);
    from_edge = longint'(edge_count);
    run_periods(4, 0.02);
    met = overlaps_met(table_in, from_edge, slot_min);
    $display("kl_sc_tb: completion overlap at SLOT_MIN %0d, groups of %0d: %0d segments with slots skipped under a completion and later slots fired",
             slot_min, frame_shots, met);
    if (round < 2) total += met;

    // The segment with FIRE clear after a run resolves at the edge at which mirror OK seen low
    // enters Fault, then at the edge of a disable, and starts the completion there
    if (round == 2) begin
      for (int change = 0; change < 2; change++) begin
        longint slot_edge;
        await_run_end(table_in, slot_edge);
        if (change == 0) begin
          mirror.set_ok_at_edge(0, slot_edge + 14);
          mirror.set_ok_at_edge(1, slot_edge + 20);
        end else begin
          aim_write(slot_edge + 16, SC_CTRL, ctrl_word(0));
        end
        run_for(longint'(frame_shots) * longint'(slot_min) + 2000, 0.02);
        drain_log();
        if (change == 0) fault_clear();
        else enable_block();
        expect_lock(setup.lock_periods + 3);
        run_periods(1, 0.02);
      end
    end
  end
  if (total == 0) report_error("no completion met the slots of a segment that fired after it");
  drain_log();
endtask

// A read whose access phase ends at the given edge, with its data
task automatic aim_read_data(longint done_at, logic [11:0] address, output logic [31:0] data);
  bit slverr;
  longint done_edge;
  if (longint'(edge_count) > done_at - 2) begin
    $fatal(1, "read aimed at edge %0d planned too late", done_at);
  end
  wait_edge(done_at - 2);
  access(1'b0, address, '0, 4'h0, 3'b000, data, slverr, done_edge);
  if (done_edge != done_at) $fatal(1, "read aimed at edge %0d ended at %0d", done_at, done_edge);
endtask

// The next accepted rising edge, at least margin edges ahead with none before it
task automatic await_next_rising(longint margin, output longint rising);
  forever begin
    await_rising(0, rising);
    if (rising - longint'(edge_count) >= margin) return;
    wait_edge(rising + 1);
  end
endtask

// The late count steps to 65,535 at an edge that the bench works out from the rising edges:
// every step of the table's first segment is late, the walk ends before the next rising edge,
// and STAT_CLEAR is written at that edge
task automatic clear_at_saturation();
  kl_sc_table  late_table = new();
  int          late_slots = int'((plant_period - 400.0) / 16.0) - 1;
  int          walks = (65535 + late_slots - 1) / late_slots;
  int          rest = 65535 - (walks - 1) * late_slots;
  longint      rising;
  longint      clear_at;
  longint      target = EDGE_NEVER;
  longint      edges[$];
  logic [31:0] data;

  // Slots at every phase from 0, each late at its ready edge, then a segment with FIRE clear
  late_table.add(0, 1, 0, 1);
  late_table.add(longint'(late_slots), 0, 0, 0);
  disable_block();
  run_for(longint'(written.frame_shots) * 1400 + 2000, 0.02);
  load_both(late_table);
  enable_block();
  expect_lock(written.lock_periods + 3);

  // Counters cleared after a walk has ended, then the walks-th walk after it saturates
  await_next_rising(100, rising);
  clear_at = rising + 16 * longint'(late_slots + 1) + 100;
  aim_write(clear_at, SC_CTRL, ctrl_word(1, 0, 0, 1));
  while (target == EDGE_NEVER) begin
    int count = 0;
    wait_cycles(longint'(plant_period / 4.0));
    accepted_rising(edges);
    foreach (edges[index]) begin
      if (edges[index] <= clear_at) continue;
      count++;
      if (count == walks) begin
        target = edges[index] + 16 * longint'(rest);
        break;
      end
    end
  end
  aim_read_data(target - 3, SC_LATE_COUNT, data);
  if (data[15:0] != 16'hfffe) begin
    report_error($sformatf("late count %0d before edge %0d, so STAT_CLEAR at edge %0d misses the step to 65,535",
                           data[15:0], target - 3, target));
  end
  aim_write(target, SC_CTRL, ctrl_word(1, 0, 0, 1));
  read_reg(SC_IRQ_STATUS, data);
  read_reg(SC_LATE_COUNT, data);
  run_for(2000, 0.05);
endtask

// Requests that meet at one edge and that the other tests leave out: a push lost while
// IRQ_STATUS.LOG is clear, a pop of an empty log at a push, SWAP at the edge a pending swap
// lands, a table write at the edge its bank becomes active for a new walk, faults that gather
// in FAULT_CAUSE, FAULT_CLEAR and a disable at the edge of a fault, mirror OK low at a rising
// edge, and STAT_CLEAR at the edge a counter steps to 65,535
task automatic test_edge_meetings();
  sched_setup_t setup;
  kl_sc_table   table_in;
  longint       rising;
  longint       slot_edges[$];
  logic [31:0]  data;
  edge_limit = 64'd4_000_000;
  mirror.delay = 2.0 + real'(rng.below(6)) + 0.5;
  start_mirror(real'(33000 + rng.below(600)), 0.0, 0, 0.0, 0.0);
  setup = default_setup(plant_period);
  setup.frame_shots = 1;
  table_in = grid_table(plant_period, 1000.0, 8, 8, 0);
  bring_up(setup, table_in, setup.lock_periods + 3);
  run_periods(1, 0.02);

  // A full log loses a push while IRQ_STATUS.LOG is clear, which the lost push sets again
  read_reg(SC_STATUS, data);
  while (data[12:8] != 5'd16) begin
    wait_cycles(1000);
    read_reg(SC_STATUS, data);
  end
  await_slots(60, 1, slot_edges);
  wait_edge(slot_edges[0] + 2);
  write_reg(SC_IRQ_STATUS, 32'h0c0);
  read_reg(SC_IRQ_STATUS, data);
  wait_edge(slot_edges[0] + 1500);
  read_reg(SC_IRQ_STATUS, data);
  read_reg(SC_LOG_OVERFLOW_COUNT, data);

  // A pop of an empty log at the edge of a push appends the entry
  drain_log();
  for (int round = 0; round < 2; round++) begin
    await_slots(20, 2, slot_edges);
    wait_edge(slot_edges[0] + 2);
    drain_log();
    aim_write(slot_edges[1], SC_CTRL, ctrl_word(1, 0, 0, 0, 1));
    read_reg(SC_LOG_PHASE, data);
    read_reg(SC_STATUS, data);
  end

  // SWAP written at the edge at which a pending swap lands changes nothing. Both banks hold the
  // table, and the bench's belief takes the second request back.
  load_idle(table_in);
  for (int round = 0; round < 2; round++) begin
    await_next_rising(300, rising);
    aim_write(rising - 100 - rng.below(100), SC_CTRL, ctrl_word(1, 0, 1));
    aim_write(rising, SC_CTRL, ctrl_word(1, 0, 1));
    active_bank = 1 - active_bank;
    meter.map = banks[active_bank];
    read_reg(SC_STATUS, data);
    run_periods(1, 0.02);
  end

  // Entry 0's STEP written at the rising edge at which a pending swap makes its bank active: the
  // walk that starts there uses it
  begin
    longint old_step = table_in.segments[0].step;
    longint new_step = phase_of(1500.0 + real'(rng.below(400)), plant_period);
    await_next_rising(300, rising);
    aim_write(rising - 100, SC_CTRL, ctrl_word(1, 0, 1));
    aim_write(rising - 3, SC_SEG_BASE, table_in.lo_word(0));
    aim_write(rising, 12'(SC_SEG_BASE + 4), {8'h00, 24'(new_step)});
    banks[active_bank].segments[0].step = new_step;
    banks[1-active_bank].segments[0].step = old_step;
    run_periods(2, 0.03);
  end

  // Faults gather in FAULT_CAUSE until FAULT_CLEAR: mirror OK, a disable and enable, and an
  // unexpected pulse
  mirror.set_ok_at_edge(0, longint'(edge_count) + 40);
  mirror.set_ok_at_edge(1, longint'(edge_count) + 44);
  run_for(400, 0.0);
  disable_block();
  enable_block();
  expect_lock(setup.lock_periods + 3);
  laser.extra(now_cycles() + 20.0);
  run_for(400, 0.0);
  read_reg(SC_FAULT_CAUSE, data);
  read_reg(SC_STATUS, data);
  fault_clear();
  read_reg(SC_FAULT_CAUSE, data);
  expect_lock(setup.lock_periods + 3);

  // FAULT_CLEAR, then a disable, at the edge at which mirror OK seen low enters Fault
  for (int round = 0; round < 2; round++) begin
    longint ok_edge = longint'(edge_count) + 100;
    mirror.set_ok_at_edge(0, ok_edge);
    mirror.set_ok_at_edge(1, ok_edge + 3);
    aim_write(ok_edge + 2, SC_CTRL, ctrl_word(round == 0, round == 0));
    read_reg(SC_FAULT_CAUSE, data);
    read_reg(SC_STATUS, data);
    run_for(300, 0.0);
    if (round == 0) fault_clear();
    else enable_block();
    expect_lock(setup.lock_periods + 3);
  end

  // Mirror OK seen low at an accepted rising edge: the edge measures its period, the walk stops
  // with no missed count, and the state leaves Locked
  await_next_rising(300, rising);
  mirror.set_ok_at_edge(0, rising - 2);
  mirror.set_ok_at_edge(1, rising + 2);
  wait_edge(rising + 10);
  read_reg(SC_MISSED_COUNT, data);
  read_reg(SC_PERIOD, data);
  read_reg(SC_FAULT_CAUSE, data);
  fault_clear();
  expect_lock(setup.lock_periods + 3);
  run_periods(1, 0.02);

  clear_at_saturation();

  // A walk whose one slot lies past the next rising edge is cut there, with a missed count while
  // the state stays Locked and none at the rising edge at which mirror OK is seen low
  begin
    kl_sc_table tail_table = new();
    tail_table.add(PHASE_FULL - 64, 0, 0, 1);
    disable_block();
    write_reg(SC_OFFSET, 32'd300);
    load_both(tail_table);
    enable_block();
    expect_lock(setup.lock_periods + 3);
    run_periods(1.5, 0.02);
    await_next_rising(300, rising);
    mirror.set_ok_at_edge(0, rising - 2);
    mirror.set_ok_at_edge(1, rising + 2);
    wait_edge(rising + 10);
    read_reg(SC_MISSED_COUNT, data);
    fault_clear();
    expect_lock(setup.lock_periods + 3);
    run_periods(1, 0.02);
  end
endtask

// Landing windows that reach back: strobes that lead their phase, met at both ends of segments

function automatic real distance_of(real value);
  return (value < 0.0) ? -value : value;
endfunction

// The slot phase whose true time lies nearest the edge, and that time
function automatic void nearest_slot(longint edge_index, ref longint phases[$],
                                     output longint phase, output real tau);
  real    true_phase = mirror.phase_at(real'(edge_index));
  longint number = longint'($floor(true_phase));
  tau = 1.0e18;
  phase = -1;
  for (longint period = number - 1; period <= number + 1; period++) begin
    foreach (phases[slot]) begin
      real fraction = real'(phases[slot]) / real'(PHASE_FULL);
      real candidate = mirror.time_of_phase(real'(period) + fraction);
      if (distance_of(candidate - real'(edge_index)) < distance_of(tau - real'(edge_index))) begin
        tau = candidate;
        phase = phases[slot];
      end
    end
  end
endfunction

// Strobes of a scene against the true time of their slot's phase, and the slot pulses that landed
// in a region other than their slot's segment
task automatic landing_figures(string scene, kl_sc_table table_in, longint from_edge,
                               output int leading);
  longint phases[$];
  int     seen = 0;
  int     fired = 0;
  real    largest = 0.0;
  int     landed_before = 0;
  int     landed_after = 0;
  int     pulses = 0;

  table_in.slot_phases(phases);
  leading = 0;
  foreach (strobes[index]) begin
    longint phase;
    real    tau;
    if (strobes[index].edge_index < from_edge) continue;
    nearest_slot(strobes[index].edge_index, phases, phase, tau);
    seen++;
    fired += strobes[index].fire;
    if (tau > real'(strobes[index].edge_index)) begin
      leading++;
      if (tau - real'(strobes[index].edge_index) > largest) begin
        largest = tau - real'(strobes[index].edge_index);
      end
    end
  end

  foreach (meter.pulses[index]) begin
    longint phase;
    real    tau;
    if (!meter.pulses[index].slot || meter.pulses[index].edge_index < from_edge) continue;
    nearest_slot(meter.pulses[index].edge_index, phases, phase, tau);
    pulses++;
    if (meter.pulses[index].region == table_in.region_of(phase)) continue;
    if (meter.pulses[index].tau < tau) landed_before++;
    else landed_after++;
  end
  $display("kl_sc_tb: landing %s: %0d strobes (%0d fired), %0d before the true time of their phase, largest lead %.2f cycles; %0d slot pulses, %0d landed in the region before their slot's segment, %0d in the region after",
           scene, seen, fired, leading, largest, pulses, landed_before, landed_after);
endtask

function automatic sched_setup_t landing_setup();
  sched_setup_t setup = default_setup(plant_period);
  setup.t_min = 8000;
  setup.t_max = 12000;
  setup.t_jump = 500;
  setup.duty_tol = 500;
  setup.edge_timeout = 7500;
  setup.blank = 64;
  setup.lock_periods = 2;
  setup.offset = -int'(SYNC_EDGES);
  setup.slot_min = SLOT_MIN_FLOOR;
  setup.frame_shots = 1;
  setup.emit_window = int'(EMIT_WINDOW_RESET);
  setup.landing_window = int'(LANDING_WINDOW_RESET);
  setup.landing_lead = (probe == "lead") ? 0 : LandingLeadReset;
  setup.pulse_energy = 1;
  setup.refill_period = 5000;
  setup.region_cap = 2;
  setup.region_refill = 1;
  setup.global_cap = 'hff_ffff;
  setup.global_refill = 'hff_ffff;
  return setup;
endfunction

// Entry 127 is written first with a region of its own, then the table, whose LAST entry ends the
// bench's copy again. Only the design's RAM keeps entry 127.
task automatic load_both_with_127(kl_sc_table table_in, int region);
  if (enabled) $fatal(1, "load_both_with_127 while enabled");
  repeat (2) begin
    write_reg(12'(SC_SEG_BASE + 8 * 127), {2'b01, 6'(region), 24'hf0_0000});
    write_reg(12'(SC_SEG_BASE + 8 * 127 + 4), 32'(phase_of(900.0, plant_period)));
    load_idle(table_in);
    write_reg(SC_CTRL, ctrl_word(0, 0, 1));
  end
endtask

// Segments of two slots 1,100 cycles apart, each followed by the next segment at the given
// distance after its second slot, and a last segment of one slot. With wrap, a segment with FIRE
// clear comes next and the last slot lies wrap cycles before the end of the period, so that its
// window reaches entry 0 of the next.
function automatic kl_sc_table forward_table(int distances[$], int wrap, int regions[$]);
  kl_sc_table table_out = new();
  real        at = 40.0;
  int         count = distances.size();
  foreach (distances[index]) begin
    table_out.add(phase_of(at, plant_period), phase_of(1100.0, plant_period), regions[index], 1);
    at += 1100.0 + real'(distances[index]);
  end
  if (wrap > 0) begin
    table_out.add(phase_of(at, plant_period), 0, regions[count], 0);
    table_out.add(phase_of(plant_period - real'(wrap), plant_period), 64'hff_ffff,
                  regions[count+1], 1);
  end else begin
    table_out.add(phase_of(at, plant_period), 64'hff_ffff, regions[count], 1);
  end
  return table_out;
endfunction

task automatic test_landing_lead();
  sched_setup_t setup;
  kl_sc_table   table_in;
  int           regions[$];
  int           leading;
  longint       from_edge;
  int           distances[$] = '{5, 60, 150, 250, 330, 341, 360, 399, 400, 401, 1050, 1100};
  edge_limit = 64'd4_500_000;
  for (int region = 0; region < REGIONS; region++) regions.push_back(region);

  // A 10,000-cycle mirror whose comparator answers each crossing up to 2 cycles late and has no
  // delay of its own. The pulse leaves at the edge that samples the strobe, because a span of 1 ns
  // gives a code delay of 0.
  mirror.delay = 0.0;
  start_mirror(10000.0, 2.0, 0, 0.0, 0.0);
  set_span(1);
  setup = landing_setup();

  // Segment 1 starts at phase 0.95 in region 2, after six slots of region 1 that use up its
  // refills. A strobe of segment 1 that leads its phase lands in region 1.
  table_in = new();
  table_in.add(0, 2396746, 1, 1);
  table_in.add(15938355, 64'd1 << 23, 2, 1);
  bring_up(setup, table_in, setup.lock_periods + 3);
  from_edge = longint'(edge_count);
  run_periods(120, 0.01);
  landing_figures("segment start", table_in, from_edge, leading);
  if (leading == 0) report_error("landing segment start: no strobe led its phase");

  // The comparator never answers before the crossing, so the leads above stay within a few cycles.
  // A period that grows by 10 cycles a period adds up to 9.5 cycles of lead at phase 0.95.
  mirror.drift = 1.0e-3;
  from_edge = longint'(edge_count);
  run_periods(30, 0.01);
  landing_figures("growing period", table_in, from_edge, leading);
  mirror.drift = -1.0e-3;
  run_periods(30, 0.01);
  mirror.drift = 0.0;

  // Entry 0's first slot 19 to 29 cycles after R + OFFSET, so that it is not late and its window
  // reaches back into the last segment. Entry 127 has another region, which must not be charged.
  disable_block();
  run_for(2000, 0.0);
  regions.shuffle();
  table_in = new();
  table_in.add(phase_of(real'(19 + rng.below(11)), plant_period), phase_of(1400.0, plant_period),
               regions[0], 1);
  table_in.add(phase_of(4000.0, plant_period), phase_of(1400.0, plant_period), regions[1], 1);
  table_in.add(phase_of(7800.0, plant_period), phase_of(1300.0, plant_period), regions[2], 1);
  load_both_with_127(table_in, regions[3]);
  enable_block();
  expect_lock(setup.lock_periods + 3);
  from_edge = longint'(edge_count);
  run_periods(30, 0.01);
  landing_figures("entry 0", table_in, from_edge, leading);

  // Code delays up to 341 cycles at a 1,024 ns span, with slots 5 to 1,100 cycles before the next
  // segment and, in the last round, before the end of the period
  disable_block();
  run_for(2000, 0.0);
  set_span(1024);
  setup.slot_min = 1050;
  write_reg(SC_SLOT_MIN, 32'(setup.slot_min));
  for (int round = 0; round < 4; round++) begin
    int picked[$];
    picked.delete();
    distances.shuffle();
    regions.shuffle();
    for (int index = 0; index < 3; index++) picked.push_back(distances[index]);
    table_in = forward_table(picked, (round == 3) ? 5 + rng.below(395) : 0, regions);
    load_both_with_127(table_in, regions[5]);
    enable_block();
    expect_lock(setup.lock_periods + 3);
    from_edge = longint'(edge_count);
    run_periods(20, 0.01);
    landing_figures($sformatf("forward round %0d", round), table_in, from_edge, leading);
    disable_block();
    run_for(2000, 0.0);
  end
endtask

task automatic run_test(string name);
  case (name)
    "lock":           test_lock();
    "drift":          test_drift();
    "period_jump":    test_period_jump();
    "stall":          test_stall();
    "mirror_ok":      test_mirror_ok();
    "energy":         test_energy();
    "cap_lower":      test_cap_lower();
    "region_edges":   test_region_edges();
    "slot_min_floor": test_slot_min_floor();
    "swap":           test_swap();
    "skips":          test_skips();
    "completion":     test_completion();
    "completion_overlap": test_completion_overlap();
    "log_overflow":   test_log_overflow();
    "emissions":      test_emissions();
    "reset_mid":      test_reset_mid();
    "collisions":     test_collisions();
    "edge_meetings":  test_edge_meetings();
    "throughput":     test_throughput();
    "phase":          test_phase();
    "phase50":        test_phase50();
    "lock_time":      test_lock_time();
    "landing_lead":   test_landing_lead();
    default:          $fatal(1, "unknown test %s", name);
  endcase
endtask
