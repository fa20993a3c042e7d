// Tests of the chained testbench

localparam real DarkSun = 2.0e-5;
localparam real Sunlight = 2.0e-3;
localparam real FullSun = 0.3;
localparam int SweepPhotons[3] = '{2, 4, 8};

// Both blocks configured, the core enabled, shots from 16 edges on
task automatic chain_start(bit code_en, bit mon_en);
  configure_top();
  configure_xcorr(code_en, mon_en);
  enable_top();
  start_shots();
endtask

// The correlator alone in reset from this edge for hold edges, then programmed again
task automatic reset_xcorr(int hold, bit code_en, bit mon_en);
  longint unsigned first = edge_count;
  longint unsigned last = first + 64'(hold - 1);
  xc_rst_n = 1'b0;
  $fwrite(scene_fd, "xreset %0d %0d\n", first, last);
  wait_edge(last + 1);
  xc_rst_n = 1'b1;
  configure_xcorr(code_en, mon_en);
endtask

// The core alone in reset from this edge for hold edges, then configured and enabled again
task automatic reset_top(int hold);
  longint unsigned first = edge_count;
  longint unsigned last = first + 64'(hold - 1);
  rst_n = 1'b0;
  $fwrite(scene_fd, "reset %0d %0d\n", first, last);
  tracker = new();
  apb.tracker = tracker;
  rec_check = new();
  rec_sink.consumer = rec_check;
  snap_check = new();
  snap_sink.consumer = snap_check;
  wait_edge(last + 1);
  rst_n = 1'b1;
  configure_top();
  enable_top();
endtask

// Edge of the strobe of a planned shot, counted from the first shot planned after start_shots
function automatic longint unsigned shot_edge(longint unsigned first_edge, int shot);
  return first_edge + 64'(shot) * 64'(ShotPeriod);
endfunction

// Two frames of hard targets beside a same-family sensor, coding on
task automatic test_smoke();
  random_code_table();
  chain_start(1, 1);
  repeat (2) begin
    kl_coded_scene scene = target_scene();
    scene.interferers.push_back(make_interferer(INTERFERER_FAMILY, 1.0, 1.0));
    plan_frame(scene);
  end
endtask

// The correlator reset alone in the middle of a frame, while the laser goes on firing, first for a
// few edges and then across strobes
task automatic test_xreset();
  longint unsigned first_edge;
  int shot = 20 + rng.below(30);
  random_code_table();
  chain_start(1, 1);
  first_edge = next_shot_edge;
  repeat (8) begin
    kl_coded_scene scene = target_scene();
    scene.interferers.push_back(make_interferer(INTERFERER_PULSED, 1.0, 1.0));
    plan_frame(scene);
  end
  wait_edge(shot_edge(first_edge, FrameShots + shot) + 64'(100 + rng.below(600)));
  reset_xcorr(2 + rng.below(6), 1, 1);
  xreset_long_holds(first_edge);
endtask

// The core reset alone in the middle of a frame; the correlator keeps its sequence
task automatic test_treset();
  longint unsigned first_edge;
  int shot = 20 + rng.below(30);
  random_code_table();
  chain_start(1, 1);
  first_edge = next_shot_edge;
  repeat (4) plan_frame(target_scene());
  wait_edge(shot_edge(first_edge, FrameShots + shot) + 64'(100 + rng.below(600)));
  reset_top(3 + rng.below(4));
endtask

// A target near bin 2,000 in every pixel and the span's largest delay in every frame's last
// shot: its far echoes come at raw time 2,255 ns and must be counted in their own frame
task automatic test_xr4();
  kl_coded_scene scene = new();
  random_code_table();
  for (int entry = FrameShots - 1; entry < CODE_TABLE_ENTRIES; entry += FrameShots) begin
    code_table[entry] = (entry % 128 == FrameShots - 1) ? CODE_DELAY_MAX : SpanNs - 1;
  end
  for (int pixel = 0; pixel < LANES; pixel++) begin
    scene.sun_rate[pixel] = 0.001;
    scene.add_hard(pixel, 1996.0 + 5.0 * rng.uniform(), 5.0);
    scene.add_hard(pixel, rng.range(340.0, 1500.0), 4.0);
  end
  chain_start(1, 1);
  repeat (3) plan_frame(scene);
endtask

// Ghost rejection scenes. The main set alternates a same-family sensor and a pulsed sensor, both
// at our rate and one detected photon per shot per lane. The sweep runs 2, 4 and 8 photons in
// the dark and in sunlight, and a same-family sensor 0.1% off our rate. With coding off our
// sensor and the same-family sensor both fire uncoded.
task automatic test_ghost();
  string set_name = "main";
  string table_name = "random";
  int frames = 32;
  real main_photons = 1.0;
  void'($value$plusargs("set=%s", set_name));
  void'($value$plusargs("photons=%f", main_photons));
  void'($value$plusargs("table=%s", table_name));
  void'($value$plusargs("frames=%d", frames));
  if (set_name != "main" && set_name != "sweep") $fatal(1, "unknown ghost set %s", set_name);
  if (table_name == "spread") spread_code_table();
  else if (table_name == "random") random_code_table();
  else $fatal(1, "unknown code table %s", table_name);
  chain_start(coding, 0);
  for (int frame = 0; frame < frames; frame++) begin
    kl_coded_scene scene;
    kl_interferer_kind_e kind;
    real photons = main_photons;
    real ratio = 1.0;
    real sun = -1.0;
    if (set_name == "main") begin
      kind = (frame % 2 == 0) ? INTERFERER_FAMILY : INTERFERER_PULSED;
    end else begin
      int setting = frame % 14;
      if (setting < 12) begin
        kind = (setting < 6) ? INTERFERER_FAMILY : INTERFERER_PULSED;
        photons = real'(SweepPhotons[(setting / 2) % 3]);
      end else begin
        kind  = INTERFERER_FAMILY;
        ratio = 1.001;
      end
      sun = (setting % 2 == 0) ? DarkSun : Sunlight;
    end
    scene = target_scene(sun);
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int index = 0; index < scene.hard[pixel].size(); index++) begin
        if (target_snr(scene, pixel, index) < 10.0) $fatal(1, "target below peak SNR 10");
      end
    end
    scene.interferers.push_back(make_interferer(kind, photons, ratio));
    plan_frame(scene);
  end
endtask

// Monitor windows. Even windows hold a pulsed sensor locked to our slots, over an ordinary scene,
// a wall or the cover-glass return. Odd windows hold no other sensor, and of every ten of them three
// hold hard targets up to the lane's full rate, two fog, two rain, one full sun, one a wall and one
// the cover-glass return.
typedef enum int {
  MONITOR_TARGETS,
  MONITOR_FOG,
  MONITOR_RAIN,
  MONITOR_SUN,
  MONITOR_WALL,
  MONITOR_GLASS
} monitor_kind_e;

localparam monitor_kind_e MonitorClean[10] = '{
    MONITOR_TARGETS,
    MONITOR_TARGETS,
    MONITOR_TARGETS,
    MONITOR_FOG,
    MONITOR_FOG,
    MONITOR_RAIN,
    MONITOR_RAIN,
    MONITOR_SUN,
    MONITOR_WALL,
    MONITOR_GLASS
};
localparam monitor_kind_e MonitorInterfered[3] = '{MONITOR_TARGETS, MONITOR_WALL, MONITOR_GLASS};
localparam string MonitorNames[6] = '{"targets", "fog", "rain", "sun", "wall", "glass"};

// A wall or the cover glass is detected in every shot and lane. At 5 photons a pixel misses
// 0.7% of its shots, and 16 is the brightest hard target of these scenes.
localparam real BrightLow = 5.0;
localparam real BrightHigh = 16.0;

// Pixels of one wall lie within this many ns of each other, and the cover glass returns at a
// round trip of one to five ns
localparam real WallDepth = 2.0;
localparam real GlassLow = 1.0;
localparam real GlassHigh = 5.0;

// Width in ns of the raw times at which the pixels see the pulsed sensor
real interferer_spread = 16.0;

// Shots of a monitor window, each window a scene of its own
int window_shots = FrameShots;

// Monitor latches of the interface specification
localparam logic [11:0] MonPeak = 12'h020;
localparam logic [11:0] MonMean = 12'h024;
localparam logic [11:0] MonTotalA = 12'h028;
localparam logic [11:0] MonTotalB = 12'h02c;
localparam logic [11:0] MonShots = 12'h030;
localparam int MonLatchEdges = 13;

function automatic kl_coded_scene monitor_scene(int window);
  kl_coded_scene scene = new();
  bit interfered = (window % 2 == 0);
  monitor_kind_e kind = interfered ? MonitorInterfered[(window / 2) % 3] :
      MonitorClean[(window / 2) % 10];
  real wall_ns = rng.range(40.0, 2000.0);
  real glass_ns = rng.range(GlassLow, GlassHigh);
  real bright = log_uniform(BrightLow, BrightHigh);
  scene.fog_start  = rng.range(2.0, 30.0);
  scene.fog_length = rng.range(8.0, 60.0);
  for (int pixel = 0; pixel < LANES; pixel++) begin
    int targets = (kind == MONITOR_WALL) ? 0 : 1 + rng.below(3);
    scene.sun_rate[pixel] = (kind == MONITOR_SUN) ? FullSun : rng.range(0.001, 0.02);
    for (int target = 0; target < targets; target++) begin
      real amplitude = (kind == MONITOR_TARGETS && !interfered) ? log_uniform(0.5, 16.0) :
          log_uniform(0.3, 6.0);
      scene.add_hard(pixel, rng.range(40.0, 2000.0), amplitude);
    end
    if (kind == MONITOR_WALL) scene.add_hard(pixel, wall_ns + rng.range(0.0, WallDepth), bright);
    if (kind == MONITOR_GLASS) scene.add_hard(pixel, glass_ns, bright);
    if (kind == MONITOR_FOG) scene.fog_amplitude[pixel] = rng.range(1.0, 10.0);
    if (kind == MONITOR_RAIN) begin
      repeat (1 + rng.below(3)) begin
        int first = rng.below(window_shots - 8);
        scene.add_raindrop(pixel, rng.range(20.0, 300.0), rng.range(1.0, 5.0), first,
                           first + 4 + rng.below(24));
      end
    end
  end
  if (interfered) begin
    kl_interferer other = new(rng, INTERFERER_PULSED);
    real offset = rng.range(64.0, real'(BINS));
    other.coded = 0;
    foreach (other.photons[pixel]) begin
      other.photons[pixel] = 1.0;
      other.offset_ns[pixel] = offset + interferer_spread * rng.range(-0.5, 0.5);
    end
    scene.interferers.push_back(other);
  end

  // The score reads each window's class from this line
  $fwrite(scene_fd, "window %0d %s%s\n", next_frame, MonitorNames[kind],
          interfered ? "+interferer" : "");
  return scene;
endfunction

// Monitor latches read after each window, which ends at the first strobe of the next one.
// +interferer_spread sets the width in ns of the raw times at which the pixels see the pulsed
// sensor (16 by default). +mon_window, +mon_k and +mon_min give MON_CFG (its reset value by
// default), and a window of +mon_window shots holds one scene. +table=alternate gives our table
// the alternating halves of the interface specification, and each window of an even length must
// then hold as many shots in one set as in the other.
task automatic test_monitor();
  string table_name = "random";
  int windows = 48;
  int mon_k = 64;
  int mon_min = 96;
  longint unsigned first_edge;
  logic [31:0] count;
  logic [31:0] status;
  logic [31:0] data;
  int unsigned flagged_before = 0;
  void'($value$plusargs("interferer_spread=%f", interferer_spread));
  void'($value$plusargs("windows=%d", windows));
  void'($value$plusargs("mon_window=%d", window_shots));
  void'($value$plusargs("mon_k=%d", mon_k));
  void'($value$plusargs("mon_min=%d", mon_min));
  void'($value$plusargs("table=%s", table_name));
  if (window_shots < 16 || window_shots > 255) $fatal(1, "monitor window of %0d shots", window_shots);
  stim.frame_shots = window_shots;
  if (table_name == "alternate") alternate_code_table();
  else if (table_name == "random") random_code_table();
  else $fatal(1, "unknown code table %s", table_name);
  xc_write(kl_xc_pkg::XC_MON_CFG, {4'h0, 12'(mon_min), 8'(mon_k), 8'(window_shots)});
  chain_start(1, 1);
  first_edge = next_shot_edge;
  for (int window = 0; window < windows; window++) begin
    kl_coded_scene scene = monitor_scene(window);
    for (int shot = 0; shot < window_shots; shot++) plan_shot(scene, shot, next_frame);
    next_frame++;
  end
  plan_shot(null, 0, next_frame);
  for (int window = 0; window < windows; window++) begin
    wait_edge(shot_edge(first_edge, (window + 1) * window_shots) + 64'(MonLatchEdges + 2));
    xc_read(kl_xc_pkg::XC_MON_COUNT, count);
    xc_read(kl_xc_pkg::XC_STATUS, status);
    xc_read(MonPeak, data);
    xc_read(MonMean, data);
    xc_read(MonTotalA, data);
    xc_read(MonTotalB, data);
    xc_read(MonShots, data);
    if (count[15:0] != 16'(window + 1)) begin
      report_error($sformatf("MON_COUNT reads %0d windows after window %0d", count[15:0], window));
    end
    if (int'(count[31:16]) - int'(flagged_before) != int'(status[21])) begin
      report_error($sformatf("window %0d: flagged count went from %0d to %0d, STATUS.FLAG %0b",
                             window, flagged_before, count[31:16], status[21]));
    end
    if (data[7:0] + data[23:16] != 8'(window_shots)) begin
      report_error($sformatf("window %0d: MON_SHOTS %08h for %0d shots", window, data,
                             window_shots));
    end
    if (table_name == "alternate" && window_shots % 2 == 0 && data[7:0] != data[23:16]) begin
      report_error($sformatf("window %0d: MON_SHOTS %08h, sets not even on the alternating table",
                             window, data));
    end
    flagged_before = count[31:16];
  end
endtask

task automatic run_chain_test(string name);
  case (name)
    "smoke":    test_smoke();
    "xreset":   test_xreset();
    "treset":   test_treset();
    "xr4":      test_xr4();
    "ghost":    test_ghost();
    "monitor":  test_monitor();
    "coded_weather": test_coded_weather();
    "coded_ranging": test_coded_ranging();
    "coded_sweep": test_coded_sweep();
    default:    $fatal(1, "unknown test %s", name);
  endcase
endtask
