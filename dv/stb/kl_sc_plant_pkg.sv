// Mirror, laser driver and energy meter of the scheduler's plant

interface kl_sc_plant_if;
  logic sense;
  logic ok;
  logic toggle;
endinterface

package kl_sc_plant_pkg;
  import kl_tb_pkg::*;
  import kl_sc_pkg::*;

  // Clock of every bench that uses this plant: rising edge k at 1.5 + 3 k ns. Times of the plant
  // are in cycles from edge 0.
  localparam real CYCLE_NS = 3.0;
  localparam real FIRST_EDGE_NS = 1.5;
  localparam longint PHASE_FULL = 64'd1 << 24;
  localparam longint EDGE_NEVER = 64'h3fff_ffff_ffff_ffff;

  // An asynchronous input changes a quarter cycle before the edge that first samples it, so the
  // first synchronizer flop never sees a change at its own edge
  localparam real DRIVE_LEAD = 0.25;

  // Region index of the field in the meter
  localparam int FIELD = 64;

  function automatic real now_cycles();
    return ($realtime - FIRST_EDGE_NS) / CYCLE_NS;
  endfunction

  function automatic real cycles_to_ns(real tau);
    return FIRST_EDGE_NS + CYCLE_NS * tau;
  endfunction

  // First rising edge that samples a change at time tau
  function automatic longint sample_edge(real tau);
    return longint'($ceil(tau));
  endfunction

  task automatic wait_cycles_until(real tau);
    real target = cycles_to_ns(tau);
    if (target > $realtime) #(target - $realtime);
  endtask

  task automatic wait_drive_time(longint edge_index);
    wait_cycles_until(real'(edge_index) - DRIVE_LEAD);
  endtask

  function automatic real frac(real value);
    return value - $floor(value);
  endfunction

  // Segment table
  typedef struct {
    longint start;
    longint step;
    int     region;
    bit     fire;
  } kl_sc_segment_t;

  class kl_sc_table;
    kl_sc_segment_t segments[$];

    function void add(longint start, longint step, int region, bit fire);
      segments.push_back('{start: start, step: step, region: region, fire: fire});
    endfunction

    function int size();
      return segments.size();
    endfunction

    function kl_sc_table copy();
      kl_sc_table other = new();
      other.segments = segments;
      return other;
    endfunction

    function logic [31:0] lo_word(int index);
      logic [31:0] word = '0;
      word[23:0] = 24'(segments[index].start);
      word[29:24] = 6'(segments[index].region);
      word[30] = segments[index].fire;
      word[31] = (index == segments.size() - 1);
      return word;
    endfunction

    function logic [31:0] hi_word(int index);
      return {8'h00, 24'(segments[index].step)};
    endfunction

    function longint bound(int index);
      return (index + 1 < segments.size()) ? segments[index+1].start : PHASE_FULL;
    endfunction

    // The segment whose phase range holds the phase. Entry 0 starts at phase 0 whatever its START,
    // as the governor takes it, and the last segment ends at the end of the period.
    function int segment_of(longint phase);
      for (int index = segments.size() - 1; index > 0; index--) begin
        if (phase >= segments[index].start) return index;
      end
      return 0;
    endfunction

    function int region_of(longint phase);
      return segments[segment_of(phase)].region;
    endfunction

    // Phases of every slot of the segments with FIRE set, in table order
    function void slot_phases(ref longint phases[$]);
      phases.delete();
      foreach (segments[index]) begin
        longint phase = segments[index].start;
        if (!segments[index].fire) continue;
        phases.push_back(phase);
        if (segments[index].step == 0) continue;
        phase += segments[index].step;
        while (phase < bound(index)) begin
          phases.push_back(phase);
          phase += segments[index].step;
        end
      end
    endfunction

    function bit same_regions(kl_sc_table other);
      if (other.size() != size()) return 0;
      foreach (segments[index]) begin
        if (segments[index].start != other.segments[index].start) return 0;
        if (segments[index].region != other.segments[index].region) return 0;
      end
      return 1;
    endfunction
  endclass

  // One zero crossing of the mirror and the comparator's answer to it
  typedef struct {
    real    tau;
    bit     rising;
    real    first_toggle;
    longint first_edge;
    longint settle_edge;
    bit     cancelled;
  } kl_sc_crossing_t;

  // The true phase is piecewise linear: phase + (t - tau) rate from each anchor on
  typedef struct {
    real tau;
    real phase;
    real rate;
  } kl_sc_anchor_t;

  // Resonant MEMS mirror with its sense comparator and amplitude control
  class kl_sc_mirror;
    virtual kl_sc_plant_if vif;
    kl_rng                 rng;

    real                   drift = 0.0;
    real                   duty = 0.5;
    real                   delay = 4.0;
    real                   jitter = 0.0;
    int                    chatter_pairs = 0;
    real                   chatter_span = 0.0;
    real                   amplitude = 1.0;
    real                   jump_period = 0.0;

    kl_sc_anchor_t         anchors[$];
    kl_sc_crossing_t       crossings[$];
    real                   cursor_tau;
    real                   cursor_phase;
    real                   cursor_period;
    bit                    stopped = 0;
    real                   stop_tau = 0.0;
    real                   stop_phase = 0.0;
    real                   stopped_period = 0.0;
    bit                    ok_level = 1;
    bit                    running = 0;
    real                   ok_changes[$];
    bit                    sense_level;
    bit                    planned_level;
    event                  wake;

    function new(virtual kl_sc_plant_if vif, kl_rng rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    // Sets the mirror running at the given phase (in periods) from now, and drives its inputs
    task start(real period, real phase);
      real tau = now_cycles();
      cursor_tau = tau;
      cursor_phase = phase;
      cursor_period = period;
      anchors.delete();
      anchors.push_back('{tau: tau, phase: phase, rate: 1.0 / period});
      sense_level = frac(phase) < duty;
      planned_level = sense_level;
      vif.sense = sense_level;
      vif.ok = ok_level;
      if (!running) begin
        running = 1;
        fork
          run();
        join_none
      end
    endtask

    function real phase_at(real tau);
      for (int index = anchors.size() - 1; index >= 0; index--) begin
        if (anchors[index].tau <= tau || index == 0) begin
          return anchors[index].phase + (tau - anchors[index].tau) * anchors[index].rate;
        end
      end
      return 0.0;
    endfunction

    // Time at which the moving mirror reaches the phase
    function real time_of_phase(real phase);
      for (int index = anchors.size() - 1; index >= 0; index--) begin
        if (anchors[index].rate > 0.0 && (anchors[index].phase <= phase || index == 0)) begin
          return anchors[index].tau + (phase - anchors[index].phase) / anchors[index].rate;
        end
      end
      return 0.0;
    endfunction

    // Length of the period that starts at the rising crossing of the given phase number
    function real period_of(longint number);
      for (int index = anchors.size() - 1; index >= 0; index--) begin
        if (anchors[index].rate > 0.0 && anchors[index].phase <= real'(number) + 1e-9) begin
          return 1.0 / anchors[index].rate;
        end
      end
      return 1.0 / anchors[0].rate;
    endfunction

    function real angle_at(real tau);
      return amplitude * $sin(6.283185307179586 * phase_at(tau));
    endfunction

    function bit is_stopped_at(real tau);
      return stopped && tau >= stop_tau;
    endfunction

    // Phase within the period as a 24-bit fraction
    function longint table_phase_at(real tau);
      longint phase = longint'($floor(frac(phase_at(tau)) * real'(PHASE_FULL)));
      return (phase >= PHASE_FULL) ? PHASE_FULL - 1 : phase;
    endfunction

    function void set_period(real period);
      jump_period = period;
    endfunction

    local function real next_period(real period);
      if (jump_period > 0.0) begin
        period = jump_period;
        jump_period = 0.0;
        return period;
      end
      return period * (1.0 + drift);
    endfunction

    // Comparator toggles of one crossing, collapsed to the level at each sampling edge
    local task plan_crossing(real tau, bit rising);
      real             base = tau + delay;
      real             window = (chatter_span > jitter) ? chatter_span : jitter;
      real             times[$];
      int              pairs = (chatter_pairs > 0) ? rng.below(chatter_pairs + 1) : 0;
      int              index = crossings.size();
      bit              level = planned_level;
      longint          last_edge = -1;
      kl_sc_crossing_t crossing;

      times.push_back(base + jitter * (2.0 * rng.uniform() - 1.0));
      repeat (2 * pairs) times.push_back(base + window * (2.0 * rng.uniform() - 1.0));
      foreach (times[i]) if (times[i] < tau + 0.01) times[i] = tau + 0.01;
      times.sort();

      crossing.tau = tau;
      crossing.rising = rising;
      crossing.first_toggle = times[0];
      crossing.first_edge = -1;
      crossing.settle_edge = -1;
      crossing.cancelled = 0;
      crossings.push_back(crossing);

      foreach (times[i]) begin
        automatic longint edge_index = sample_edge(times[i]);
        level = !level;
        if (i + 1 < times.size() && sample_edge(times[i+1]) == edge_index) continue;
        if (level == planned_level) continue;
        planned_level = level;
        if (level == rising && crossings[index].first_edge < 0) begin
          crossings[index].first_edge = edge_index;
        end
        crossings[index].settle_edge = edge_index;
        begin
          automatic bit drive_level = level;
          fork
            drive_sense(index, edge_index, drive_level);
          join_none
        end
      end
      if (planned_level != rising) $fatal(1, "mirror: crossing at %.1f ends at the wrong level", tau);
    endtask

    local task drive_sense(int index, longint edge_index, bit level);
      wait_drive_time(edge_index);
      if (!crossings[index].cancelled) begin
        vif.sense = level;
        sense_level = level;
      end
    endtask

    // Plans the next crossing after the cursor
    local task plan_next();
      // The level decides the kind, so that a change of duty never plans two alike
      real base = $floor(cursor_phase);
      bit  rising = !planned_level;
      real target = rising ? base + 1.0 : base + duty;
      real tau;
      if (target <= cursor_phase) target = cursor_phase + 1.0e-6;
      tau = cursor_tau + (target - cursor_phase) * cursor_period;
      if (rising) begin
        cursor_period = next_period(cursor_period);
        anchors.push_back('{tau: tau, phase: target, rate: 1.0 / cursor_period});
      end
      cursor_tau = tau;
      cursor_phase = target;
      plan_crossing(tau, rising);
    endtask

    local function int crossings_ahead();
      int  count = 0;
      real tau = now_cycles();
      for (int index = crossings.size() - 1; index >= 0; index--) begin
        if (crossings[index].tau <= tau) break;
        if (!crossings[index].cancelled) count++;
      end
      return count;
    endfunction

    // Keeps two crossings planned ahead, so the next rising edge is always known
    task run();
      forever begin
        if (stopped) begin
          @(wake);
          continue;
        end
        while (crossings_ahead() < 2) plan_next();
        wait_cycles_until(next_crossing() + 0.001);
      end
    endtask

    local function real next_crossing();
      real tau = now_cycles();
      real found = tau;
      for (int index = crossings.size() - 1; index >= 0; index--) begin
        if (crossings[index].cancelled) continue;
        if (crossings[index].tau <= tau) break;
        found = crossings[index].tau;
      end
      return found;
    endfunction

    // The angle freezes now. Crossings already passed finish their comparator toggles.
    function void stop_now();
      real tau = now_cycles();
      if (stopped) return;
      stop_phase = phase_at(tau);
      stopped_period = 1.0;
      for (int index = anchors.size() - 1; index >= 0; index--) begin
        if (anchors[index].tau <= tau) begin
          stopped_period = 1.0 / anchors[index].rate;
          break;
        end
      end
      foreach (crossings[index]) if (crossings[index].tau > tau) crossings[index].cancelled = 1;
      while (anchors.size() > 1 && anchors[$].tau > tau) void'(anchors.pop_back());
      anchors.push_back('{tau: tau, phase: stop_phase, rate: 0.0});
      // The level the comparator will hold once the last passed crossing has settled
      planned_level = frac(stop_phase) < duty;
      stopped = 1;
      stop_tau = tau;
    endfunction

    task restart_now();
      real tau = now_cycles();
      if (!stopped) return;
      anchors.push_back('{tau: tau, phase: stop_phase, rate: 1.0 / stopped_period});
      cursor_tau = tau;
      cursor_phase = stop_phase;
      cursor_period = stopped_period;
      stopped = 0;
      while (crossings_ahead() < 2) plan_next();
      ->wake;
    endtask

    // Mirror OK, first sampled at the given edge
    task set_ok_at_edge(bit level, longint edge_index);
      ok_changes.push_back(real'(edge_index) - DRIVE_LEAD);
      fork
        begin
          wait_drive_time(edge_index);
          vif.ok = level;
          ok_level = level;
        end
      join_none
    endtask

    task set_ok_at(bit level, real tau);
      set_ok_at_edge(level, sample_edge(tau));
    endtask

    // The amplitude control loses the mirror: the swing collapses and mirror OK falls after the
    // driver's own reaction time
    task lose_amplitude(real ok_lag);
      amplitude = 0.2;
      set_ok_at(0, now_cycles() + ok_lag);
    endtask

    task lose_amplitude_at_edge(longint ok_edge);
      amplitude = 0.2;
      set_ok_at_edge(0, ok_edge);
    endtask

    task restore_amplitude(real ok_lag);
      amplitude = 1.0;
      set_ok_at(1, now_cycles() + ok_lag);
    endtask

    // Crossings planned or passed
    function int rising_after(longint after_edge, output kl_sc_crossing_t crossing);
      foreach (crossings[index]) begin
        if (crossings[index].cancelled || !crossings[index].rising) continue;
        if (crossings[index].first_edge > after_edge) begin
          crossing = crossings[index];
          return index;
        end
      end
      return -1;
    endfunction

    // The rising crossing before the given one, not cancelled
    function int rising_before(int index);
      for (int other = index - 1; other >= 0; other--) begin
        if (!crossings[other].cancelled && crossings[other].rising) return other;
      end
      return -1;
    endfunction

    function int last_crossing_before(real tau);
      for (int index = crossings.size() - 1; index >= 0; index--) begin
        if (!crossings[index].cancelled && crossings[index].tau <= tau) return index;
      end
      return -1;
    endfunction
  endclass

  // Stand-in for the correlator's code delay: a random delay of the span per shot
  class kl_sc_code_stub;
    kl_rng rng;
    int    span_ns = 256;

    function new(kl_rng rng);
      this.rng = rng;
    endfunction

    function int next_delay();
      return rng.below(span_ns);
    endfunction
  endclass

  // A pulse that left the laser
  typedef struct {
    real    tau;
    longint edge_index;
    longint phase;
    int     region;
    int     energy;
    bit     slot;
    bit     stopped;
  } kl_sc_pulse_t;

  // A setting of the governor as the meter sees it: written at first, surely in effect from settle
  typedef struct {
    longint first;
    longint settle;
    longint value;
  } kl_sc_setting_t;

  typedef enum int {
    SET_REGION_CAP    = 0,
    SET_GLOBAL_CAP    = 1,
    SET_REGION_REFILL = 2,
    SET_GLOBAL_REFILL = 3
  } kl_sc_setting_e;

  // Energy that reached each region and the field, against the caps and refills in effect
  class kl_sc_meter;
    kl_sc_mirror    mirror;
    kl_sc_table     map;
    kl_sc_pulse_t   pulses[$];
    kl_sc_setting_t settings[4][$];
    longint         period_from[$];
    longint         period_value[$];
    longint         reset_first[$];
    longint         reset_last[$];
    longint         last_edge = 0;
    int             report_limit = 8;

    // Figures of the last check
    longint         tick_edges[$];
    longint         tick_sum[2][$];
    longint         tightest[FIELD+1];
    longint         tightest_edge[FIELD+1];
    int             violations;

    function new(kl_sc_mirror mirror);
      this.mirror = mirror;
      for (int kind = 0; kind < 4; kind++) settings[kind].delete();
    endfunction

    function void note_reset(longint edge_index);
      if (reset_last.size() > 0 && reset_last[$] == edge_index - 1) reset_last[$] = edge_index;
      else begin
        reset_first.push_back(edge_index);
        reset_last.push_back(edge_index);
      end
      for (int kind = 0; kind < 4; kind++) begin
        settings[kind].push_back('{first: edge_index, settle: edge_index, value: 0});
      end
      period_from.push_back(edge_index + 1);
      period_value.push_back(longint'(REFILL_PERIOD_RESET));
    endfunction

    function void note_setting(kl_sc_setting_e kind, longint first, longint settle, longint value);
      settings[kind].push_back('{first: first, settle: settle, value: value});
    endfunction

    // A refill period written at an edge before which the state is not Locked is compared from
    // two edges on
    function void note_refill_period(longint first, longint value);
      period_from.push_back(first + 2);
      period_value.push_back(value);
    endfunction

    function void add_pulse(real tau, longint edge_index, int energy, bit slot);
      kl_sc_pulse_t pulse;
      pulse.tau = tau;
      pulse.edge_index = edge_index;
      pulse.energy = energy;
      pulse.slot = slot;
      pulse.stopped = mirror.is_stopped_at(tau);
      pulse.phase = mirror.table_phase_at(tau);
      pulse.region = (map == null) ? 0 : map.region_of(pulse.phase);
      pulses.push_back(pulse);
    endfunction

    // The largest value a setting may have after the edge: the last write surely in effect, and
    // every later write that may already be
    function longint setting_at(kl_sc_setting_e kind, longint edge_index);
      longint value = 0;
      int     base = -1;
      for (int index = 0; index < settings[kind].size(); index++) begin
        if (settings[kind][index].first > edge_index) break;
        if (settings[kind][index].settle <= edge_index) base = index;
      end
      if (base >= 0) value = settings[kind][base].value;
      for (int index = 0; index < settings[kind].size(); index++) begin
        if (index <= base) continue;
        if (settings[kind][index].first > edge_index) break;
        if (settings[kind][index].value > value) value = settings[kind][index].value;
      end
      return value;
    endfunction

    local function longint period_before(longint edge_index);
      longint value = longint'(REFILL_PERIOD_RESET);
      foreach (period_from[index]) begin
        if (period_from[index] <= edge_index) value = period_value[index];
      end
      return (value < 1) ? 1 : value;
    endfunction

    local function bit in_reset(longint edge_index, output longint run_last);
      foreach (reset_first[index]) begin
        if (edge_index >= reset_first[index] && edge_index <= reset_last[index]) begin
          run_last = reset_last[index];
          return 1;
        end
      end
      return 0;
    endfunction

    local function longint next_break(longint after_edge);
      longint edge_index = EDGE_NEVER;
      foreach (reset_first[index]) begin
        if (reset_first[index] > after_edge && reset_first[index] < edge_index) begin
          edge_index = reset_first[index];
        end
      end
      foreach (period_from[index]) begin
        if (period_from[index] > after_edge && period_from[index] < edge_index) begin
          edge_index = period_from[index];
        end
      end
      return edge_index;
    endfunction

    // Refill ticks up to the last edge: the counter is cleared in reset, and an edge is a tick when
    // the counter is at least the period in effect before it, less one
    function void make_ticks();
      longint edge_index = -1;
      longint counter = 0;
      longint region_total = 0;
      longint field_total = 0;
      tick_edges.delete();
      tick_sum[0].delete();
      tick_sum[1].delete();
      while (edge_index < last_edge) begin
        longint run_last;
        longint period;
        longint candidate;
        longint stop;
        if (in_reset(edge_index + 1, run_last)) begin
          counter = 0;
          edge_index = run_last;
          continue;
        end
        period = period_before(edge_index + 1);
        candidate = edge_index + ((period - counter > 1) ? period - counter : 1);
        stop = next_break(edge_index + 1);
        if (stop <= candidate) begin
          counter += stop - 1 - edge_index;
          edge_index = stop - 1;
          continue;
        end
        if (candidate > last_edge) break;
        region_total += setting_at(SET_REGION_REFILL, candidate);
        field_total += setting_at(SET_GLOBAL_REFILL, candidate);
        tick_edges.push_back(candidate);
        tick_sum[0].push_back(region_total);
        tick_sum[1].push_back(field_total);
        counter = 0;
        edge_index = candidate;
      end
    endfunction

    // Sum of the refills of the ticks at or before the edge
    function longint refills_to(int field, longint edge_index);
      int low = 0;
      int high = tick_edges.size() - 1;
      if (high < 0 || tick_edges[0] > edge_index) return 0;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (tick_edges[middle] <= edge_index) low = middle;
        else high = middle - 1;
      end
      return tick_sum[field][low];
    endfunction

    // Checks for one region (or FIELD) that the slot energy charged at edges in (a, b] is at most
    // the cap in effect after a plus the refills of (a, b], over every pair of edges. With
    // S(e) = energy - refills up to e, S(b) <= S(a) + CAP(a) for all a < b. S + CAP is constant
    // between pulses and cap writes except for refills, which only lower it, so the edges just
    // before each of these and the edges themselves are the only a worth trying.
    function int check_region(int region);
      longint       edges   [$];
      longint       energies[$];
      longint       points  [$];
      longint       cumulative = 0;
      longint       best;
      bit           have_best = 0;
      int           next_pulse = 0;
      int           found = 0;
      kl_sc_setting_e cap_kind = (region == FIELD) ? SET_GLOBAL_CAP : SET_REGION_CAP;
      int           field = (region == FIELD) ? 1 : 0;

      foreach (pulses[index]) begin
        if (!pulses[index].slot) continue;
        if (region != FIELD && (pulses[index].stopped || pulses[index].region != region)) continue;
        edges.push_back(pulses[index].edge_index);
        energies.push_back(pulses[index].energy);
      end
      tightest[region] = EDGE_NEVER;
      tightest_edge[region] = -1;
      if (edges.size() == 0) return 0;

      // Pulse edges ascend within a region except where random code delays reorder two pulses
      begin
        longint keys[$];
        longint sorted_edges[$];
        longint sorted_energies[$];
        foreach (edges[index]) keys.push_back((edges[index] << 20) | longint'(index));
        keys.sort();
        foreach (keys[index]) begin
          sorted_edges.push_back(edges[keys[index] & 64'hf_ffff]);
          sorted_energies.push_back(energies[keys[index] & 64'hf_ffff]);
        end
        edges = sorted_edges;
        energies = sorted_energies;
      end

      points.push_back(0);
      foreach (edges[index]) begin
        points.push_back(edges[index] - 1);
        points.push_back(edges[index]);
      end
      for (int index = 0; index < settings[cap_kind].size(); index++) begin
        points.push_back(settings[cap_kind][index].first - 1);
        points.push_back(settings[cap_kind][index].first);
        if (settings[cap_kind][index].settle < EDGE_NEVER) begin
          points.push_back(settings[cap_kind][index].settle - 1);
          points.push_back(settings[cap_kind][index].settle);
        end
      end
      points.sort();

      for (int index = 0; index < points.size(); index++) begin
        longint point = points[index];
        longint level;
        bit     pulse_here = 0;
        if (point < 0 || (index > 0 && points[index-1] == point)) continue;
        while (next_pulse < edges.size() && edges[next_pulse] <= point) begin
          pulse_here = pulse_here || edges[next_pulse] == point;
          cumulative += energies[next_pulse];
          next_pulse++;
        end
        level = cumulative - refills_to(field, point);
        if (pulse_here && have_best) begin
          if (best - level < tightest[region]) begin
            tightest[region] = best - level;
            tightest_edge[region] = point;
          end
          if (level > best) begin
            found++;
            if (violations + found <= report_limit) begin
              report_error($sformatf(
                           "energy bound: %s got %0d more than its cap and refills allow by edge %0d",
                           (region == FIELD) ? "the field" : $sformatf("region %0d", region),
                           level - best,
                           point
                           ));
            end
          end
        end
        if (!have_best || level + setting_at(cap_kind, point) < best) begin
          best = level + setting_at(cap_kind, point);
          have_best = 1;
        end
      end
      return found;
    endfunction

    function int check();
      violations = 0;
      make_ticks();
      for (int region = 0; region <= FIELD; region++) violations += check_region(region);
      return violations;
    endfunction

    function int slot_pulses();
      int count = 0;
      foreach (pulses[index]) count += pulses[index].slot;
      return count;
    endfunction

    function int stopped_pulses();
      int count = 0;
      foreach (pulses[index]) count += pulses[index].slot && pulses[index].stopped;
      return count;
    endfunction

    // Smallest slack over the regions that received a pulse, in energy units
    function longint least_slack(output int region, output longint edge_index);
      longint slack = EDGE_NEVER;
      region = -1;
      edge_index = -1;
      for (int index = 0; index <= FIELD; index++) begin
        if (tightest[index] < slack) begin
          slack = tightest[index];
          region = index;
          edge_index = tightest_edge[index];
        end
      end
      return slack;
    endfunction
  endclass

  // Laser driver: samples fire, arm and the code delay at the edge after a strobe, emits at the
  // strobe plus the delay and toggles its emission line a fixed latency after each pulse
  class kl_sc_laser;
    virtual kl_sc_plant_if vif;
    kl_rng                 rng;
    kl_sc_meter            meter;

    real                   latency = 6.4;
    int                    energy = 1;
    real                   miss_chance = 0.0;
    int                    span_ns = 256;
    longint                aimed[longint];
    bit                    suppressed[longint];
    int                    shots = 0;
    int                    emitted = 0;
    int                    missing = 0;
    int                    extras = 0;
    bit                    level = 0;

    function new(virtual kl_sc_plant_if vif, kl_rng rng, kl_sc_meter meter);
      this.vif = vif;
      this.rng = rng;
      this.meter = meter;
    endfunction

    function void start();
      vif.toggle = level;
    endfunction

    // The toggle of the shot of the strobe at the given edge is seen by the logic at seen_edge
    function void aim(longint strobe_edge, longint seen_edge);
      aimed[strobe_edge] = seen_edge;
    endfunction

    function void suppress(longint strobe_edge);
      suppressed[strobe_edge] = 1;
    endfunction

    // Values of the strobe's edge, sampled at the next edge
    task shot(longint strobe_edge, bit fire, bit arm, int delay_ns);
      real tau_pulse;
      real tau_toggle;
      bit  slot;
      shots++;
      if (!(fire && arm)) return;
      if (suppressed.exists(strobe_edge)) begin
        suppressed.delete(strobe_edge);
        missing++;
        return;
      end
      if (aimed.exists(strobe_edge)) begin
        tau_toggle = real'(aimed[strobe_edge] - 2) - 0.5;
        tau_pulse = tau_toggle - latency;
        if (tau_pulse < real'(strobe_edge + 1)) tau_pulse = real'(strobe_edge + 1);
        aimed.delete(strobe_edge);
      end else begin
        if (rng.chance(miss_chance)) begin
          missing++;
          return;
        end
        tau_pulse = real'(strobe_edge + 1) + real'(delay_ns) / CYCLE_NS;
        tau_toggle = tau_pulse + latency;
      end

      // A pulse later than the largest code delay is no slot's pulse, whatever its cause
      slot = tau_pulse <= real'(strobe_edge + 1) + real'(span_ns) / CYCLE_NS;
      if (!slot) extras++;
      fork
        emit(tau_pulse, tau_toggle, strobe_edge, slot);
      join_none
    endtask

    // A pulse with no slot
    task extra(real tau_pulse);
      extras++;
      fork
        emit(tau_pulse, tau_pulse + latency, -1, 0);
      join_none
    endtask

    // A pulse with no slot whose toggle is seen at the given edge
    task extra_seen_at(longint seen_edge);
      real tau_toggle = real'(seen_edge - 2) - 0.5;
      extras++;
      fork
        emit(tau_toggle - latency, tau_toggle, -1, 0);
      join_none
    endtask

    local task emit(real tau_pulse, real tau_toggle, longint strobe_edge, bit slot);
      longint toggle_edge = sample_edge(tau_toggle);
      wait_cycles_until(tau_pulse);
      emitted++;
      meter.add_pulse(tau_pulse, slot ? strobe_edge : toggle_edge + 2, energy, slot);
      wait_drive_time(toggle_edge);
      level = !level;
      vif.toggle = level;
    endtask
  endclass

endpackage
