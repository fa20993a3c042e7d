// Tests of the chained scheduler testbench

typedef struct {
  int t_min;
  int t_max;
  int t_jump;
  int duty_tol;
  int edge_timeout;
  int blank;
  int lock_periods;
  int offset;
  int slot_min;
  int frame_shots;
  int emit_window;
  int landing_window;
  int landing_lead;
  int pulse_energy;
  int refill_period;
  int region_cap;
  int region_refill;
  int global_cap;
  int global_refill;
} sched_setup_t;

// A probe programs the design against the bench's plan or shifts the plant, so that a check is
// seen to fail: misalign, xfirst, listen, latency, offset, slot_min
string probe = "";

// Settings of the scheduler for the 2 kHz mirror. The caps leave credit to spare unless a test
// tightens them.
function automatic sched_setup_t default_setup();
  sched_setup_t setup;
  setup.t_min = int'(MirrorPeriod * 0.8);
  setup.t_max = int'(MirrorPeriod * 1.25);
  setup.t_jump = int'(MirrorPeriod * 2.0e-5) + 24;
  setup.duty_tol = int'(MirrorPeriod * 0.01) + 24;
  setup.edge_timeout = int'(MirrorPeriod * 0.75);
  setup.blank = 64;
  setup.lock_periods = 1;
  setup.offset = -(int'($floor(mirror.delay + 0.5)) + 2) + ((probe == "offset") ? 20 : 0);
  setup.slot_min = SlotMin + ((probe == "slot_min") ? 2 : 0);
  setup.frame_shots = FrameShots;
  setup.emit_window = 512;
  setup.landing_window = 400;
  setup.landing_lead = 32;
  setup.pulse_energy = 1 + rng.below(3);
  setup.refill_period = 3330;
  setup.region_cap = 4096 * setup.pulse_energy;
  setup.region_refill = 64 * setup.pulse_energy;
  setup.global_cap = 16384 * setup.pulse_energy;
  setup.global_refill = 256 * setup.pulse_energy;
  return setup;
endfunction

// Every setting, written while the block is Off
task automatic apply_sched(sched_setup_t setup);
  if (sc_enabled) $fatal(1, "scheduler settings written while enabled");
  sc_write(ScTMin, 32'(setup.t_min));
  sc_write(ScTMax, 32'(setup.t_max));
  sc_write(ScTJump, 32'(setup.t_jump));
  sc_write(ScDutyTol, 32'(setup.duty_tol));
  sc_write(ScEdgeTimeout, 32'(setup.edge_timeout));
  sc_write(ScTrack, {8'h00, 8'(setup.lock_periods), 16'(setup.blank)});
  sc_write(ScOffset, 32'(setup.offset) & 32'hffff);
  sc_write(ScSlotMin, 32'(setup.slot_min));
  sc_write(ScFrameShots, 32'(setup.frame_shots));
  sc_write(ScWindows, {4'h0, 12'(setup.landing_window), 4'h0, 12'(setup.emit_window)});
  sc_write(ScPulseEnergy, 32'(setup.pulse_energy));
  sc_write(ScRefillPeriod, 32'(setup.refill_period));
  sc_write(ScRegionCap, 32'(setup.region_cap));
  sc_write(ScRegionRefill, 32'(setup.region_refill));
  sc_write(ScGlobalCap, 32'(setup.global_cap));
  sc_write(ScGlobalRefill, 32'(setup.global_refill));
  sc_write(ScLandingLead, 32'(setup.landing_lead));
  sc_write(ScIrqEnable, 32'h1ff);
endtask

// The same table in both banks, so that the bank a reset makes active holds it too
task automatic load_table(kl_sc_table table_in);
  if (sc_enabled) $fatal(1, "table loaded while enabled");
  repeat (2) begin
    for (int index = 0; index < table_in.size(); index++) begin
      sc_write(12'(ScSegBase + 8 * index), table_in.lo_word(index));
      sc_write(12'(ScSegBase + 8 * index + 4), table_in.hi_word(index));
    end
    sc_write(ScCtrl, 32'h1 << ScSwap);
  end
  table_now = table_in;
  meter.map = table_in;
  foreach (table_in.segments[index]) begin
    $fwrite(scene_fd, "table %0d %0d %0d %0d %0d\n", index, table_in.segments[index].start,
            table_in.segments[index].step, table_in.segments[index].region,
            table_in.segments[index].fire);
  end
endtask

function automatic longint phase_of(real cycles);
  return longint'($ceil(cycles * real'(PHASE_FULL) / MirrorPeriod));
endfunction

function automatic int region_at(real phase, int regions);
  real angle = $sin(6.283185307179586 * phase);
  int  region = int'($floor((angle + 1.0) / 2.0 * real'(regions)));
  return (region >= regions) ? regions - 1 : region;
endfunction

// Slots on one grid from 40 cycles after the rising edge, step phase apart, in segments whose
// region follows the mirror angle. With turnarounds, slots where the angle passes 0.9 of the
// swing fall in segments with FIRE clear: at the negative turnaround only for 1, at both for 2.
// The last slot is a segment of its own whose step runs past the period, so the next period's
// first slot comes at least a step and 48 cycles later.
function automatic kl_sc_table grid_table(longint step, int regions, int turnarounds);
  kl_sc_table table_out = new();
  longint     first = phase_of(40.0);
  int         slots = int'((PHASE_FULL - first - step - phase_of(48.0)) / step) + 1;
  int         run_region = -1;
  bit         run_fire = 0;
  for (int slot = 0; slot < slots; slot++) begin
    longint phase = first + longint'(slot) * step;
    real    fraction = real'(phase) / real'(PHASE_FULL);
    int     region = region_at(fraction, regions);
    real    angle = $sin(6.283185307179586 * fraction);
    bit     fire = !((turnarounds > 0 && angle < -0.9) || (turnarounds > 1 && angle > 0.9));
    if (!fire) region = run_region < 0 ? region : run_region;
    if (slot == slots - 1) begin
      table_out.add(phase, 64'hff_ffff, region, fire);
    end else if (slot == 0 || region != run_region || fire != run_fire) begin
      table_out.add(phase, fire ? step : 64'd0, region, fire);
    end
    run_region = region;
    run_fire   = fire;
  end
  if (table_out.size() > 128) $fatal(1, "grid table of %0d segments", table_out.size());
  return table_out;
endfunction

// Slots spaced at SLOT_MIN for every period estimate down to 1.5e-4 below the nominal period,
// in four regions, all firing
function automatic kl_sc_table slot_min_table();
  longint step = longint'($ceil(
      real'(SlotMin) * real'(PHASE_FULL) / (MirrorPeriod * (1.0 - 1.5e-4))
  ));
  longint first = phase_of(40.0);
  int slots = int'((PHASE_FULL - first - step - phase_of(48.0)) / step) + 1;
  kl_sc_table table_out = new();
  for (int part = 0; part < 4; part++) begin
    table_out.add(first + longint'((slots - 1) * part / 4) * step, step, part, 1);
  end
  table_out.add(first + longint'(slots - 1) * step, 64'hff_ffff, 3, 1);
  return table_out;
endfunction

function automatic int table_slots(kl_sc_table table_in);
  longint phases[$];
  table_in.slot_phases(phases);
  return phases.size();
endfunction

// Code tables
function automatic void random_code_table(int low, int high);
  foreach (code_table[entry]) code_table[entry] = low + rng.below(high - low + 1);
endfunction

// Scenes: hard targets of peak SNR 10 or more with 16 SPADs, drawn as in the correlator chain
function automatic kl_coded_scene target_scene();
  kl_coded_scene scene = new();
  for (int pixel = 0; pixel < LANES; pixel++) begin
    int count = 1 + rng.below(2);
    scene.sun_rate[pixel] = rng.range(0.001, (count == 1) ? 0.004 : 0.0015);
    for (int target = 0; target < count; target++) begin
      real bin;
      if (count == 1) bin = rng.range(340.0, 2001.0);
      else if (target == 0) bin = rng.range(340.0, 1100.0);
      else bin = rng.range(1200.0, 2001.0);
      scene.add_hard(pixel, bin, rng.range(4.0, 6.0));
    end
  end
  return scene;
endfunction

// A far target near bin 2,000 in every pixel beside a nearer one
function automatic kl_coded_scene far_scene();
  kl_coded_scene scene = new();
  for (int pixel = 0; pixel < LANES; pixel++) begin
    scene.sun_rate[pixel] = 0.001;
    scene.add_hard(pixel, 1996.0 + 5.0 * rng.uniform(), 5.0);
    scene.add_hard(pixel, rng.range(340.0, 1500.0), 4.0);
  end
  return scene;
endfunction

// Shots with fire low see the same sky and nothing of ours
function automatic void use_scene(kl_coded_scene scene);
  scene_lit  = scene;
  scene_dark = new();
  foreach (scene.sun_rate[pixel]) scene_dark.sun_rate[pixel] = scene.sun_rate[pixel];
  for (int pixel = 0; pixel < LANES; pixel++) begin
    for (int index = 0; index < scene.hard[pixel].size(); index++) begin
      $fwrite(scene_fd, "target %0d %0.4f %0.4f\n", pixel, scene.hard[pixel][index].bin,
              scene.hard[pixel][index].amplitude);
    end
  end
endfunction

// Core and correlator
task automatic configure_top();
  logic [31:0] status;
  logic [31:0] frame_cfg = '0;
  logic [31:0] window = '0;
  logic [31:0] shot_cfg = '0;
  logic [31:0] filter = 32'hC0304003;
  for (int poll = 0;; poll++) begin
    top_read(TopStatus, status);
    if (status[0] === 1'b1) break;
    if (poll > 1000) $fatal(1, "STATUS.INIT_DONE did not rise");
  end
  frame_cfg[8:0] = 9'(FrameShots);
  frame_cfg[31:16] = 16'(ListenTimeout - ((probe == "listen") ? 40 : 0));
  window[26:16] = 11'(BINS - 1);
  shot_cfg[7:0] = 8'(tracker.skip_max);
  shot_cfg[20:16] = 5'(16);
  filter[23:16] = 8'(ChainPromK);
  top_write(TopFrameCfg, frame_cfg);
  top_write(TopWindow, window);
  top_write(TopShotCfg, shot_cfg);
  top_write(TopFilter, filter);
  top_write(TopIrqEnable, 32'h7f);
  snap_check.pixel = rng.below(LANES);
  top_write(TopSnapCfg, 32'h100 | 32'(snap_check.pixel));
  tracker.shots_per_frame = FrameShots;
  tracker.listen_timeout  = ListenTimeout;
endtask

// ENABLE of the core set again; the frames opened from here on start a new count against the
// groups
task automatic enable_top(string why);
  longint unsigned done_edge;
  apb.write(TopCtrl, 32'h1, done_edge);
  $fwrite(scene_fd, "realign %s %0d\n", why, done_edge);
endtask

task automatic configure_xcorr();
  logic [31:0] ctrl = '0;
  for (int entry = 0; entry < 256; entry++) begin
    xc_write(XcTableBase + 12'(4 * entry), 32'(code_table[entry]));
  end
  xc_write(XcIrqEnable, XcIrqMask);
  ctrl[0]   = 1'b1;
  ctrl[1]   = 1'b1;
  ctrl[7:4] = 4'(SpanLog2);
  ctrl[8]   = 1'b1;
  xc_write(XcCtrl, ctrl);
endtask

// Mirror
task automatic start_mirror();
  mirror.delay = rng.range(2.0, 8.0);
  mirror.jitter = 2.0;
  mirror.chatter_pairs = 2;
  mirror.chatter_span = 2.0;
  mirror.drift = rng.chance(0.5) ? 1.0e-5 : -1.0e-5;

  // The first rising crossing a few thousand cycles ahead, to keep the runs short
  mirror.start(MirrorPeriod, 1.0 - 4000.0 / MirrorPeriod);
  $fwrite(sc_fd, "cfg mirror %.1f delay %.3f jitter 2 chatter 2 2 drift %.3g\n", MirrorPeriod,
          mirror.delay, mirror.drift);
endtask

// Accepted rising edges, as the comparator and the synchronizer give them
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

// ENABLE set 150 to 250 edges before an accepted rising edge, so that the lock comes one period
// later
task automatic enable_sched();
  longint rising = EDGE_NEVER;
  longint enable_at;
  repeat (64) begin
    rising = next_rising(longint'(edge_count) + 300);
    if (rising != EDGE_NEVER) break;
    wait_cycles(4000);
  end
  if (rising == EDGE_NEVER) $fatal(1, "no rising edge can be predicted at edge %0d", edge_count);
  enable_at = rising - 150 - rng.below(100);
  wait_edge(enable_at - 2);
  sc_write(ScCtrl, 32'h1 << ScEnable);
endtask

task automatic wait_lock();
  longint stop_edge = longint'(edge_count) + longint'(3.0 * MirrorPeriod);
  while (sc_arm !== 1'b1) begin
    if (longint'(edge_count) > stop_edge) begin
      report_error($sformatf("no lock by edge %0d", edge_count));
      return;
    end
    wait_cycles(500);
  end
endtask

// The frame log read and emptied as software does
task automatic poll_log();
  logic [31:0] status;
  logic [31:0] group;
  logic [31:0] phase;
  logic [31:0] counts;
  sc_read(ScStatus, status);
  repeat (int'(status[12:8])) begin
    sc_read(ScLogGroup, group);
    sc_read(ScLogPhase, phase);
    sc_read(ScLogCounts, counts);
    sc_write(ScCtrl, (32'(sc_enabled) << ScEnable) | (32'h1 << ScLogPop));
    $fwrite(scene_fd, "logread %0d %0d %0d %0d %0d %0d %0d %0d\n", edge_count, group[15:0],
            group[31:16], phase[23:0], counts[9:0], counts[19:10], counts[29:20], counts[31:30]);
  end
endtask

task automatic run_for(longint cycles);
  longint stop_edge = longint'(edge_count) + cycles;
  while (longint'(edge_count) < stop_edge) begin
    longint left = stop_edge - longint'(edge_count);
    wait_cycles((left > 20000) ? 20000 : left);
    poll_log();
  end
endtask

// Until the given number of groups has ended and the open group holds first to last strobes
task automatic wait_group(int groups, int first, int last);
  while (groups_done < groups || group_fill < first || group_fill > last) begin
    @(negedge clk);
    if (edge_count % 20000 == 0) poll_log();
  end
endtask

task automatic wait_completion();
  logic [31:0] status;
  do begin
    wait_cycles(4000);
    sc_read(ScStatus, status);
  end while (status[ScCompleting] !== 1'b0);
endtask

// A place between strobes: 150 to 600 edges after the last one, before the next can come
task automatic wait_between_strobes();
  wait_edge(last_strobe + 150 + rng.below(450));
endtask

// Common start: all three blocks configured, the core enabled, then the scheduler locked
task automatic bring_up(sched_setup_t setup, kl_sc_table table_in, kl_coded_scene scene);
  use_scene(scene);
  configure_top();
  configure_xcorr();
  apply_sched(setup);
  load_table(table_in);
  enable_top("start");
  start_mirror();
  enable_sched();
  wait_lock();
endtask

// An access whose setup phase is at the first edge with rst_n high, started at the falling edge
// that releases the reset
task automatic first_access(virtual kl_tb_apb_if bus, logic [11:0] address,
                            output logic [31:0] data, output bit slverr, output longint done_edge);
  bus.psel = 1'b1;
  bus.penable = 1'b0;
  bus.pwrite = 1'b0;
  bus.paddr = address;
  bus.pwdata = '0;
  bus.pstrb = '0;
  bus.pprot = '0;
  @(negedge clk);
  bus.penable = 1'b1;
  done_edge   = longint'(edge_count);
  @(posedge clk);
  if (bus.pready !== 1'b1) begin
    report_error($sformatf(
                 "access set up at the first edge after a reset waits at edge %0d", done_edge));
  end
  data   = bus.prdata;
  slverr = bus.pslverr;
  @(negedge clk);
  bus.psel = 1'b0;
  bus.penable = 1'b0;
  bus.paddr = '0;
endtask

// Resets of one block alone for hold edges, each with a read at the first edge after
task automatic reset_sched(int hold);
  longint first;
  longint last;
  longint done_edge;
  logic [31:0] data;
  bit slverr;
  @(negedge clk);
  first = longint'(edge_count);
  last = first + longint'(hold - 1);
  sc_rst_n = 1'b0;
  sc_enabled = 0;
  pulse_energy = 1;
  laser.energy = 1;
  $fwrite(scene_fd, "gap %0d reset\n", first);
  wait_edge(last);
  @(negedge clk);
  sc_rst_n = 1'b1;
  first_access(sc_bus, ScStatus, data, slverr, done_edge);
  $fwrite(sc_fd, "apb %0d 0 %03h 00000000 0 %08h %0d\n", done_edge, ScStatus, data, slverr);
  if (done_edge != last + 2) report_error($sformatf("scheduler access ended at %0d", done_edge));
endtask

task automatic reset_xcorr(int hold, bit at_strobe);
  longint first;
  longint last;
  longint done_edge;
  logic [31:0] data;
  bit slverr;

  // At the falling edge after a strobe, so that the correlator is in reset when it would take it
  if (at_strobe) begin
    do @(negedge clk); while (sc_strobe !== 1'b1);
  end else begin
    @(negedge clk);
  end
  first = longint'(edge_count);
  last = first + longint'(hold - 1);
  xc_rst_n = 1'b0;
  $fwrite(scene_fd, "xreset %0d %0d\n", first, last);
  wait_edge(last);
  @(negedge clk);
  xc_rst_n = 1'b1;
  first_access(xc_bus, XcShotCount, data, slverr, done_edge);
  $fwrite(scene_fd, "xread %0d %03h %08h %0d\n", done_edge, XcShotCount, data, slverr);
  if (done_edge != last + 2) report_error($sformatf("correlator access ended at %0d", done_edge));
endtask

task automatic reset_top(int hold);
  longint first;
  longint last;
  longint done_edge;
  logic [31:0] data;
  bit slverr;
  @(negedge clk);
  first = longint'(edge_count);
  last  = first + longint'(hold - 1);
  rst_n = 1'b0;
  $fwrite(scene_fd, "reset %0d %0d\n", first, last);
  tracker = new();
  apb.tracker = tracker;
  rec_check = new();
  rec_sink.consumer = rec_check;
  snap_check = new();
  snap_sink.consumer = snap_check;
  wait_edge(last);
  @(negedge clk);
  rst_n = 1'b1;
  first_access(apb_bus, TopStatus, data, slverr, done_edge);
  $fwrite(scene_fd, "read %0d %03h %08h %0d\n", done_edge, TopStatus, data, slverr);
  if (done_edge != last + 2) report_error($sformatf("core access ended at %0d", done_edge));
endtask

// Checks of the plant's own record

function automatic void target_miss(string message);
  target_misses++;
  report_error({"MISS target ", message});
endfunction

// The slot of the table nearest a strobe: the true time of its phase, allowing 16 cycles plus the
// phase times the change of the period from the one before
function automatic void nearest_slot(longint edge_index, const ref longint phases[$],
                                     output real slot_time, output real allowance,
                                     output longint slot_phase);
  real    best = 1.0e18;
  real    true_phase = mirror.phase_at(real'(edge_index));
  longint number = longint'($floor(true_phase));
  longint fraction = longint'($floor((true_phase - real'(number)) * real'(PHASE_FULL)));
  int     next = 0;
  longint candidates[4][2];
  slot_time = 0.0;
  allowance = 0.0;
  slot_phase = -1;
  while (next < phases.size() && phases[next] < fraction) next++;
  candidates[0] = '{number, next - 1};
  candidates[1] = '{number, next};
  candidates[2] = '{number - 1, phases.size() - 1};
  candidates[3] = '{number + 1, 0};
  foreach (candidates[pick]) begin
    longint period = candidates[pick][0];
    longint slot = candidates[pick][1];
    real    share;
    real    at;
    real    error;
    real    change;
    if (slot < 0 || slot >= phases.size()) continue;
    share = real'(phases[slot]) / real'(PHASE_FULL);
    at = mirror.time_of_phase(real'(period) + share);
    error = real'(edge_index) - $ceil(at);
    change = mirror.period_of(period) - mirror.period_of(period - 1);
    if ((error < 0.0 ? -error : error) < (best < 0.0 ? -best : best)) begin
      best = error;
      slot_time = at;
      allowance = 16.0 + share * ((change < 0.0) ? -change : change);
      slot_phase = phases[slot];
    end
  end
endfunction

// Every strobe against the edge at which the true phase equals the nearest slot phase of the
// table. The bench holds the fired strobes to it, and logs every strobe's figures so that the
// checker holds every slot strobe to it, fired or not.
function automatic void check_phase();
  longint phases       [$];
  real    worst = 0.0;
  real    worst_excess = -1.0e9;
  longint worst_edge = -1;
  int     checked = 0;
  table_now.slot_phases(phases);
  foreach (strobes[index]) begin
    real    slot_time;
    real    allowance;
    longint slot_phase;
    real    best;
    nearest_slot(strobes[index].edge_index, phases, slot_time, allowance, slot_phase);
    best = real'(strobes[index].edge_index) - $ceil(slot_time);
    $fwrite(scene_fd, "phase %0d %0.1f %0.3f\n", strobes[index].edge_index + ShotLag, best,
            allowance);
    if (!strobes[index].fire) continue;
    checked++;
    if ((best < 0.0 ? -best : best) - allowance > worst_excess) begin
      worst_excess = (best < 0.0 ? -best : best) - allowance;
      worst = best;
      worst_edge = strobes[index].edge_index;
    end
    if ((best < 0.0 ? -best : best) > allowance) begin
      target_miss($sformatf(
                  "phase: strobe at edge %0d is %.0f cycles off (allowance %.2f)",
                  strobes[index].edge_index,
                  best,
                  allowance
                  ));
    end
  end
  $display(
      "kl_schain_tb: target phase: %0d fired strobes, worst %.0f cycles at edge %0d, %.2f cycles inside its allowance",
      checked, worst, worst_edge, -worst_excess);
  if (checked == 0) target_miss("phase: no fired strobe");
endfunction

// Every pulse left the laser at its fired strobe plus the code delay, the time from which the
// plant drew our returns, and none lands where the table's FIRE is clear, such as a turnaround.
// Pulses that land before the true time of their slot's phase are counted, with those that cross
// into the segment before and its region.
function automatic void check_landing();
  longint phases[$];
  int     outside = 0;
  int     strays = 0;
  int     next = 0;
  int     leading = 0;
  int     crossed = 0;
  int     other_region = 0;
  real    largest_lead = 0.0;
  table_now.slot_phases(phases);
  foreach (meter.pulses[index]) begin
    int     segment;
    real    slot_time;
    real    allowance;
    longint slot_phase;
    if (!meter.pulses[index].slot) continue;
    while (next < strobes.size() && strobes[next].edge_index < meter.pulses[index].edge_index) begin
      next++;
    end
    if (next >= strobes.size() || strobes[next].edge_index != meter.pulses[index].edge_index ||
        !strobes[next].fire || !strobes[next].arm ||
        meter.pulses[index].tau != real'(strobes[next].edge_index + ShotLag) +
        real'(strobes[next].delay) / CYCLE_NS) begin
      strays++;
      if (strays <= 8) begin
        report_error($sformatf(
                     "pulse at %.2f for the strobe at edge %0d is not the plant's shot",
                     meter.pulses[index].tau,
                     meter.pulses[index].edge_index
                     ));
      end
    end
    segment = meter.map.segment_of(meter.pulses[index].phase);
    if (!meter.map.segments[segment].fire) begin
      outside++;
      if (outside <= 8) begin
        report_error($sformatf(
                     "pulse of the strobe at edge %0d landed at phase %06h, in segment %0d with FIRE clear",
                     meter.pulses[index].edge_index,
                     meter.pulses[index].phase,
                     segment
                     ));
      end
    end

    // Ahead of its slot
    nearest_slot(meter.pulses[index].edge_index, phases, slot_time, allowance, slot_phase);
    if (slot_phase >= 0 && meter.pulses[index].tau < slot_time) begin
      int own = meter.map.segment_of(slot_phase);
      leading++;
      if (slot_time - meter.pulses[index].tau > largest_lead) begin
        largest_lead = slot_time - meter.pulses[index].tau;
      end
      if (segment != own) crossed++;
      if (meter.map.segments[segment].region != meter.map.segments[own].region) other_region++;
    end
  end
  if (meter.slot_pulses() != emitted) begin
    report_error($sformatf("%0d pulses for %0d fired strobes", meter.slot_pulses(), emitted));
  end
  $display(
      "kl_schain_tb: landing: %0d pulses, %0d in segments with FIRE clear, %0d not at their shot's time",
      meter.slot_pulses(), outside, strays);
  $display(
      "kl_schain_tb: landing: %0d pulses before their slot's phase (largest lead %.2f cycles), %0d in the segment before, %0d in another region",
      leading, largest_lead, crossed, other_region);
endfunction

function automatic void check_energy();
  int     violations = meter.check();
  int     region;
  longint slack_edge;
  longint slack = meter.least_slack(region, slack_edge);
  if (slack == EDGE_NEVER) begin
    $display("kl_schain_tb: energy bound: %0d slot pulses, %0d other pulses, %0d violations",
             meter.slot_pulses(), laser.extras, violations);
  end else begin
    $display(
        "kl_schain_tb: energy bound: %0d slot pulses, %0d other pulses, %0d violations, least slack %0d units (%s at edge %0d)",
        meter.slot_pulses(), laser.extras, violations, slack,
        (region == FIELD) ? "field" : $sformatf("region %0d", region), slack_edge);
  end
  if (meter.slot_pulses() == 0) report_error("energy bound: no pulse reached the meter");
endfunction

// Target: every slot of every full walk after the lock fires, no skip of any kind
task automatic check_throughput(longint from_edge);
  longint        edges                             [$];
  int            expected = 0;
  int            fired = 0;
  int            others = 0;
  int            walks = 0;
  int            closest = 1 << 30;
  int            widest = 0;
  int            skips = 0;
  int            per_walk = table_slots(table_now);
  logic   [31:0] data;

  // Strobes of the full walks between accepted rising edges
  accepted_rising(edges);
  for (int index = 0; index + 1 < edges.size(); index++) begin
    if (edges[index] < from_edge || edges[index+1] > longint'(edge_count) - 8) continue;
    walks++;
    expected += per_walk;
    foreach (strobes[slot]) begin
      longint at = strobes[slot].edge_index;
      if (at <= edges[index] || at >= edges[index+1]) continue;
      if (strobes[slot].fire && strobes[slot].arm) fired++;
      else others++;
    end
  end

  // Spacing of every strobe since the lock
  for (int index = 1; index < strobes.size(); index++) begin
    int spacing = int'(strobes[index].edge_index - strobes[index-1].edge_index);
    if (strobes[index-1].edge_index < from_edge) continue;
    if (spacing < closest) closest = spacing;
    if (spacing > widest && spacing < SlotMin + 100) widest = spacing;
  end

  // DENIED, LATE, SPACING, MISSED and FILL
  for (logic [11:0] address = ScDeniedCount; address <= ScFillCount; address += 4) begin
    sc_read(address, data);
    skips += int'(data[15:0]);
  end
  $display(
      "kl_schain_tb: target throughput at SLOT_MIN %0d: %0d walks, %0d of %0d slots fired, spacing %0d to %0d within a walk, %0d denied, late, spacing, missed or fill counts, %0d strobes without a pulse",
      SlotMin, walks, fired, expected, closest, widest, skips, others);
  if (walks < 2 || fired != expected || skips != 0 || others != 0 || closest < SlotMin) begin
    target_miss($sformatf(
                "throughput at SLOT_MIN %0d: %0d of %0d slots fired in %0d walks, %0d skips, %0d without a pulse, closest %0d",
                SlotMin,
                fired,
                expected,
                walks,
                skips,
                others,
                closest
                ));
  end
endtask

// End of test: the scheduler stopped, every frame reported, the counters read
task automatic finish_test();
  int                 frames;
  longint             deadline;
  logic        [31:0] data;
  logic        [31:0] irq_status;
  logic        [31:0] irq_enable;
  int unsigned        forwarded = 0;
  int unsigned        early = 0;

  // A disable in a partly filled group, which completes, then the core's frame times out
  if (sc_arm === 1'b1) begin
    longint stop_edge = longint'(edge_count) + longint'(MirrorPeriod);
    while ((group_fill < 5 || group_fill > 50) && longint'(edge_count) < stop_edge) begin
      @(negedge clk);
    end
  end
  if (sc_enabled) sc_write(ScCtrl, 32'h0);
  wait_completion();
  wait_cycles(ListenTimeout + 2 * (TdcLatency + ListenEdges));
  while (!tdc.idle()) @(negedge clk);
  if (tracker.waits_for_shots(edge_count)) top_write(TopCtrl, 32'h0);

  frames   = tracker.frames;
  deadline = longint'(edge_count) + ProcessAllowance;
  while (rec_check.records < frames * LANES) begin
    if (longint'(edge_count) % 20000 == 0) poll_log();
    @(negedge clk);
    if (longint'(edge_count) > deadline) begin
      $fatal(1, "watchdog: %0d of %0d records by edge %0d", rec_check.records, frames * LANES,
             edge_count);
    end
  end
  wait_cycles(QuietEdges);
  if (rec_check.records != frames * LANES || rec_check.beats % RECORD_BEATS != 0) begin
    report_error(
        $sformatf(
        "%0d records (%0d beats) for %0d frames", rec_check.records, rec_check.beats, frames));
  end
  top_read(TopFrameCount, data);
  if (data[11:0] !== 12'(frames)) begin
    report_error($sformatf("FRAME_COUNT reads %0d, expected %0d", data[11:0], frames));
  end
  top_read(TopIrqStatus, data);
  @(negedge clk);
  if (irq !== |data[6:0]) report_error($sformatf("core irq_o %0b with IRQ_STATUS %02h", irq, data));
  if (snap_check.beats % SNAP_BEATS != 0) report_error("a snapshot was left unfinished");

  // The scheduler's registers, each against the model
  poll_log();
  for (int address = 'h000; address <= 'h034; address += 4) sc_read(12'(address), data);
  for (int address = 'h040; address <= 'h068; address += 4) sc_read(12'(address), data);
  for (int address = 'h080; address <= 'h0a8; address += 4) sc_read(12'(address), data);
  for (int address = 'h0c0; address <= 'h0c8; address += 4) sc_read(12'(address), data);
  sc_read(ScGlobalCredit, data);
  for (int region = 0; region < ScRegions; region++) begin
    sc_read(12'(ScRegionCredit + 4 * region), data);
  end

  // Every event the correlator took since its last reset is forwarded or dropped once
  for (int lane = 0; lane < LANES; lane++) begin
    logic [31:0] lane_fwd;
    logic [31:0] lane_early;
    xc_read(XcFwdBase + 12'(4 * lane), lane_fwd);
    xc_read(XcEarlyBase + 12'(4 * lane), lane_early);
    forwarded += lane_fwd[15:0];
    early += lane_early[15:0];
    if (int'(lane_fwd[15:0]) + int'(lane_early[15:0]) != xc_events_in[lane]) begin
      report_error($sformatf(
                   "lane %0d: FWD_COUNT %0d and EARLY_COUNT %0d after %0d events",
                   lane,
                   lane_fwd[15:0],
                   lane_early[15:0],
                   xc_events_in[lane]
                   ));
    end
  end
  xc_read(XcShotCount, data);
  if (data[15:0] != 16'(xc_strobes_in)) begin
    report_error($sformatf("SHOT_COUNT reads %0d after %0d strobes", data[15:0], xc_strobes_in));
  end
  xc_read(XcStatus, data);
  xc_read(XcMonCount, data);
  xc_read(XcIrqEnable, irq_enable);
  xc_read(XcIrqStatus, irq_status);
  @(negedge clk);
  if (xc_irq !== |(irq_status & irq_enable & XcIrqMask)) begin
    report_error($sformatf(
                 "correlator irq_o %0b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
                 xc_irq,
                 irq_status,
                 irq_enable
                 ));
  end

  // Both scenes end at the last edge logged
  @(posedge clk);
  logging = 0;
  $fwrite(scene_fd, "end %0d\n", edge_count);
  $fwrite(sc_fd, "end %0d\n", edge_count - 1);
  meter.last_edge = longint'(edge_count) - 1;

  check_phase();
  check_landing();
  check_energy();
  $display(
      "kl_schain_tb: test %s seed %0d: %0d strobes, %0d fired, %0d groups, %0d frames, %0d records",
      test_name, seed, strobes.size(), emitted, groups_done, frames, rec_check.records);
  $display("kl_schain_tb: %0d events, %0d far, %0d lost in the TDC, %0d forwarded, %0d early",
           tdc.sent, tdc.far_sent, tdc.lost, forwarded, early);
endtask

// Tests

// A few frames on a table with turnarounds, so that a group ends at a segment with FIRE clear,
// tight region caps that deny slots, then a fault in a partly filled group
task automatic test_smoke();
  sched_setup_t setup = default_setup();
  longint ok_edge;
  setup.refill_period = 4000;
  setup.region_cap = 4 * setup.pulse_energy;
  setup.region_refill = setup.pulse_energy;

  random_code_table(0, SpanNs - 1);
  bring_up(setup, grid_table(phase_of(900.0), 8, 1), target_scene());
  while (groups_done < 4) run_for(20000);

  wait_group(4, 8, 40);
  ok_edge = longint'(edge_count) + 20 + rng.below(400);
  mirror.set_ok_at_edge(0, ok_edge);
  $fwrite(scene_fd, "gap %0d fault\n", ok_edge + 2);
  wait_edge(ok_edge + 200);
  mirror.set_ok_at_edge(1, ok_edge + 300);
  wait_completion();
endtask

// Far targets with slots at SLOT_MIN, all firing: every odd code entry is the span's largest
// delay, and so is the last shot of every frame
task automatic test_far();
  sched_setup_t setup = default_setup();
  longint lock_edge;
  random_code_table(0, SpanNs - 1);
  for (int entry = 1; entry < 256; entry += 2) code_table[entry] = SpanNs - 1;
  bring_up(setup, slot_min_table(), far_scene());
  lock_edge = longint'(edge_count) - 600;
  run_for(longint'(2.4 * MirrorPeriod));
  check_throughput(lock_edge);
endtask

// kl_sched alone reset in a partly filled group. Software closes the core's open frame by
// clearing its ENABLE, sets it again and programs the scheduler again.
task automatic test_sreset();
  sched_setup_t setup = default_setup();
  random_code_table(0, 1023);
  bring_up(setup, grid_table(phase_of(900.0), 8, 0), target_scene());
  wait_group(1, 10, 40);
  wait_between_strobes();
  reset_sched(1 + rng.below(6));
  top_write(TopCtrl, 32'h0);
  enable_top("sched");
  apply_sched(setup);
  enable_sched();
  wait_lock();
  begin
    int goal = groups_done + 2;
    while (groups_done < goal) run_for(20000);
  end
endtask

// kl_xcorr alone reset in a partly filled group, taking a strobe with it on some seeds, then
// programmed again
task automatic test_xreset();
  sched_setup_t setup = default_setup();
  bit at_strobe = rng.below(2) == 0 || seed == 1;
  random_code_table(0, 1023);
  bring_up(setup, grid_table(phase_of(900.0), 8, 0), target_scene());
  if (probe == "xfirst") begin
    at_strobe = 1;
    wait_group(1, 0, 0);
  end else begin
    wait_group(1, 10, 40);
  end
  if (!at_strobe) wait_between_strobes();
  reset_xcorr(2 + rng.below(6), at_strobe);
  configure_xcorr();
  begin
    int goal = groups_done + 2;
    while (groups_done < goal) run_for(20000);
  end
endtask

// kl_top alone reset in a frame. Software stops the scheduler, lets its completion run out,
// programs and enables the core and then the scheduler.
task automatic test_treset();
  sched_setup_t setup = default_setup();
  random_code_table(0, 1023);
  bring_up(setup, grid_table(phase_of(900.0), 8, 0), target_scene());
  wait_group(1, 10, 40);
  wait_between_strobes();
  reset_top(3 + rng.below(4));
  if (probe == "misalign") begin
    configure_top();
    enable_top("top");
  end else begin
    sc_write(ScCtrl, 32'h0);
    wait_completion();
    configure_top();
    enable_top("top");
    enable_sched();
    wait_lock();
  end
  begin
    int goal = groups_done + 2;
    while (groups_done < goal) run_for(20000);
  end
endtask

task automatic run_test(string name);
  case (name)
    "smoke":  test_smoke();
    "far":    test_far();
    "sreset": test_sreset();
    "xreset": test_xreset();
    "treset": test_treset();
    default:  $fatal(1, "unknown test %s", name);
  endcase
endtask
