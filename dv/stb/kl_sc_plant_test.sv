// Self-test of the scheduler's plant, without the design
module kl_sc_plant_test;
  import kl_tb_pkg::*;
  import kl_sc_plant_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;

  logic            clk = 1'b0;
  longint unsigned edge_count = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  kl_sc_plant_if plant_bus ();

  kl_rng       rng;
  kl_sc_mirror mirror;
  kl_sc_meter  meter;
  int unsigned seed = 1;

  // Sense as the first synchronizer flop samples it, and the times at which it changed
  logic        sampled_sense;
  longint      sense_edges   [$];
  bit          sense_levels  [$];
  realtime     change_times  [$];

  always @(posedge clk) begin
    if (sampled_sense !== plant_bus.sense) begin
      sense_edges.push_back(longint'(edge_count));
      sense_levels.push_back(plant_bus.sense);
    end
    sampled_sense = plant_bus.sense;
  end

  always @(plant_bus.sense) change_times.push_back($realtime);

  // Every change lands a quarter cycle before a rising edge
  task automatic check_drive_times();
    foreach (change_times[index]) begin
      real offset = frac((change_times[index] - FIRST_EDGE_NS) / CYCLE_NS);
      if (change_times[index] > 0.0 && (offset < 0.74 || offset > 0.76)) begin
        report_error($sformatf("sense changed at %.3f ns, %.3f cycles after an edge",
                               change_times[index], offset));
      end
    end
  endtask

  // Crossings: true phase at each, comparator toggles in the window, the edge that first samples
  // the new level as recorded
  task automatic check_crossings(real window);
    int checked = 0;
    foreach (mirror.crossings[index]) begin
      kl_sc_crossing_t crossing = mirror.crossings[index];
      real phase = mirror.phase_at(crossing.tau);
      real expected = crossing.rising ? $floor(phase + 0.5) : $floor(phase) + mirror.duty;
      int  found = -1;
      if (crossing.cancelled || crossing.settle_edge >= longint'(edge_count) - 2) continue;
      if (phase - expected > 1e-6 || expected - phase > 1e-6) begin
        report_error($sformatf("crossing %0d at phase %.9f", index, phase));
      end
      if (crossing.first_toggle < crossing.tau + mirror.delay - window - 1e-6 ||
          crossing.first_toggle > crossing.tau + mirror.delay + window + 1e-6) begin
        report_error($sformatf("crossing %0d toggles %.2f cycles after it", index,
                               crossing.first_toggle - crossing.tau));
      end
      foreach (sense_edges[change]) begin
        if (sense_edges[change] == crossing.first_edge) found = change;
      end
      if (found < 0 || sense_levels[found] != crossing.rising) begin
        report_error($sformatf("crossing %0d: no change to %0d sampled at edge %0d", index,
                               crossing.rising, crossing.first_edge));
      end
      checked++;
    end
    if (checked < 10) report_error($sformatf("only %0d crossings checked", checked));
  endtask

  // Ticks and bound by brute force, edge by edge, on random pulses and settings
  int rounds_flagged = 0;

  task automatic check_meter(int round);
    kl_sc_meter  trial = new(mirror);
    int          last = 600 + rng.below(900);
    int          energy_at[];
    int          period_used[];
    longint      refill_region[];
    bit          is_tick[];
    longint      counter = 0;
    int          brute_bad = 0;
    int          meter_bad;
    int          ticks_brute = 0;
    int          period = 1 + rng.below(40);
    longint      cap = 1 + rng.below(6);
    longint      cap_low = rng.below(3);
    int          cap_write = 100 + rng.below(300);
    int          cap_settle = cap_write + 1 + rng.below(60);
    int          density;

    // Pulses at about the refill rate, so that some rounds keep within the bound and some do not
    density = int'(real'(period) * rng.range(1.0, 5.0));
    if (density < 1) density = 1;
    energy_at = new[last + 1];
    period_used = new[last + 1];
    refill_region = new[last + 1];
    is_tick = new[last + 1];
    trial.report_limit = 0;
    trial.last_edge = last;
    for (int edge_index = 0; edge_index < 6; edge_index++) trial.note_reset(edge_index);
    trial.note_setting(SET_REGION_CAP, 8, 9, cap);
    trial.note_setting(SET_REGION_REFILL, 8, 9, 1);
    trial.note_refill_period(8, period);
    trial.note_setting(SET_REGION_CAP, cap_write, cap_settle, cap_low);
    for (int edge_index = 10; edge_index <= last; edge_index++) begin
      if (rng.below(density) == 0) begin
        kl_sc_pulse_t pulse;
        pulse.edge_index = edge_index;
        pulse.energy = 1;
        pulse.slot = 1;
        pulse.stopped = 0;
        pulse.region = 0;
        trial.pulses.push_back(pulse);
        energy_at[edge_index] += 1;
      end
    end
    trial.make_ticks();
    meter_bad = trial.check_region(0);

    // Ticks: counter cleared in reset, a tick when it is at least the period before the edge less one
    for (int edge_index = 0; edge_index <= last; edge_index++) begin
      int used = (edge_index >= 10) ? period : 3330;
      if (used < 1) used = 1;
      if (edge_index < 6) begin
        counter = 0;
        continue;
      end
      if (counter >= used - 1) begin
        is_tick[edge_index] = 1;
        counter = 0;
        ticks_brute++;
      end else counter++;
    end
    if (ticks_brute != trial.tick_edges.size()) begin
      report_error($sformatf("meter round %0d: %0d ticks, brute force %0d", round,
                             trial.tick_edges.size(), ticks_brute));
    end

    // Bound over every pair of edges, with the cap of the written window taken at its largest
    for (int a = 0; a < last; a++) begin
      longint energy = 0;
      longint refills = 0;
      longint cap_a = (a < 9) ? 0 : (a < cap_write) ? cap : (a < cap_settle) ?
          ((cap > cap_low) ? cap : cap_low) : cap_low;
      for (int b = a + 1; b <= last; b++) begin
        energy += energy_at[b];
        refills += (is_tick[b] && b >= 8) ? 1 : 0;
        if (energy > cap_a + refills) begin
          brute_bad++;
          break;
        end
      end
    end
    rounds_flagged += (brute_bad > 0);
    if ((brute_bad > 0) != (meter_bad > 0)) begin
      report_error($sformatf("meter round %0d: %0d violations, brute force %0d", round, meter_bad,
                             brute_bad));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed));
    mirror = new(plant_bus, rng.fork_stream());
    mirror.delay = 4.3;
    mirror.jitter = 2.0;
    mirror.chatter_pairs = 3;
    mirror.chatter_span = 2.0;
    mirror.drift = 1e-5;
    mirror.start(1665.7, 0.3);
    fork
      mirror.run();
    join_none

    repeat (30_000) @(negedge clk);
    mirror.stop_now();
    begin
      automatic real frozen = mirror.phase_at(now_cycles());
      repeat (5_000) @(negedge clk);
      if (mirror.phase_at(now_cycles()) != frozen) report_error("phase moved while stopped");
    end
    mirror.restart_now();
    repeat (10_000) @(negedge clk);

    check_drive_times();
    check_crossings(2.0);
    for (int number = 2; number < 20; number++) begin
      automatic real ratio = mirror.period_of(number + 1) / mirror.period_of(number);
      if (number == 17 || number == 18) continue;
      if (ratio < 1.0 + 0.99e-5 || ratio > 1.0 + 1.01e-5) begin
        report_error($sformatf("period %0d drifts by %.3g", number, ratio - 1.0));
      end
    end

    // Both outcomes must occur, or the comparison shows nothing
    for (int round = 0; round < 200; round++) check_meter(round);
    if (rounds_flagged < 20 || rounds_flagged > 180) begin
      report_error($sformatf("%0d of 200 meter rounds had a violation", rounds_flagged));
    end
    $display("kl_sc_plant_test: %0d of 200 meter rounds had a violation", rounds_flagged);

    if (error_count == 0) $display("kl_sc_plant_test: PASS seed %0d", seed);
    else $display("kl_sc_plant_test: FAIL seed %0d with %0d errors", seed, error_count);
    $finish;
  end
endmodule
