// Weather tests

// Classifier settings of the weather test. KEEP_K = 12 puts the keep guard above the noise maxima
// that ride on dense fog and above weak raindrops, which reach 5 to 10 counts and would otherwise
// be protected. +class_defaults runs the test with the document's reset values instead.
localparam logic [31:0] WeatherFilter = 32'hC030_4003;

localparam int CarTolerance = 3;
localparam real SprayTolerance = 8.0;

// The filtered fog peaks one bin past the fog's start, and an echo at bin i is centred on i + 1,
// so a car two bins behind the fog peak is centred four bins past the start
localparam real CarBehindFogPeak = 4.0;

// A raindrop at night peaks at about 6 counts and spans 4 bins at half height: 0.4 photons a shot
// over 64 shots, spread to 1.7 ns together with the laser pulse
localparam real NightDropPhotons = 0.4;
localparam real NightDropSpread = 1.6;
localparam logic [31:0] NightClassCfg = 32'hA050_0C05;

function automatic real log_uniform(real low, real high);
  return $exp(rng.range($ln(low), $ln(high)));
endfunction

// Records of one frame and pixel, as the sink saw them
function automatic bit find_record(int frame, int pixel, output kl_record_seen_t found);
  foreach (rec_check.seen[index]) begin
    if (rec_check.seen[index].frame == frame && rec_check.seen[index].pixel == pixel) begin
      found = rec_check.seen[index];
      return 1;
    end
  end
  return 0;
endfunction

// Slot of the echo whose photons are centred within the tolerance of position, or -1
function automatic int echo_at(kl_record_seen_t found, real position, real tolerance);
  for (int slot = 0; slot < found.echoes; slot++) begin
    real offset = real'(found.bin[slot]) + 1.0 - position;
    if (offset <= tolerance && -offset <= tolerance) return slot;
  end
  return -1;
endfunction

task automatic wait_frames(int frames);
  while (rec_check.frames < frames) @(negedge clk);
endtask

// Every suppressed echo is a fog or a rain echo, and nothing is counted in the minimal build
task automatic check_weather_counters();
  logic [31:0] fog_count;
  logic [31:0] rain_count;
  int suppressed = 0;
  foreach (rec_check.seen[index]) suppressed += rec_check.seen[index].suppressed;
  read_reg(REG_FOG_COUNT, fog_count);
  read_reg(REG_RAIN_COUNT, rain_count);
  if (WEATHER_EN == 0) begin
    if (fog_count[11:0] != 0 || rain_count[11:0] != 0) begin
      report_error($sformatf(
                   "FOG_COUNT %0d and RAIN_COUNT %0d in a build without weather tests",
                   fog_count[11:0],
                   rain_count[11:0]
                   ));
    end
  end else if (suppressed < 4095 && int'(fog_count[11:0]) + int'(rain_count[11:0]) != suppressed)
  begin
    report_error($sformatf(
                 "FOG_COUNT %0d + RAIN_COUNT %0d, records suppressed %0d",
                 fog_count[11:0],
                 rain_count[11:0],
                 suppressed
                 ));
  end
  $display("kl_tb: FOG_COUNT %0d RAIN_COUNT %0d, %0d echoes suppressed in the records",
           fog_count[11:0], rain_count[11:0], suppressed);
endtask

// The first frame after enable has no previous frame, the others have one
task automatic check_no_prev(int frames);
  kl_record_seen_t found;
  for (int frame = 0; frame < frames; frame++) begin
    if (!find_record(frame, 0, found)) continue;
    if (found.no_prev != (frame == 0)) begin
      report_error($sformatf("frame %0d: NO_PREV %0b", frame, found.no_prev));
    end
  end
endtask

// A car must appear in its pixel's record, protected when asked
task automatic expect_car(int frame, int pixel, real position, bit protect, string what);
  kl_record_seen_t found;
  int slot;
  if (!find_record(frame, pixel, found)) begin
    report_error($sformatf("%s: no record of frame %0d pixel %0d", what, frame, pixel));
    return;
  end
  slot = echo_at(found, position, CarTolerance);
  if (slot < 0) begin
    report_error($sformatf(
                 "%s: frame %0d pixel %0d reports no echo at %0.1f (%0d echoes, %0d suppressed)",
                 what,
                 frame,
                 pixel,
                 position,
                 found.echoes,
                 found.suppressed
                 ));
  end else if (protect && !found.protect[slot]) begin
    report_error($sformatf(
                 "%s: frame %0d pixel %0d echo at bin %0d is not protected",
                 what,
                 frame,
                 pixel,
                 found.bin[slot]
                 ));
  end else begin
    $display("kl_tb: %s frame %0d pixel %0d: bin %0d class %0d width %0d protected %0b", what,
             frame, pixel, found.bin[slot], found.echo_class[slot], found.width[slot],
             found.protect[slot]);
  end
endtask

// Random weather frame. The sky runs from a dark night to 2 Mcps of sun per pixel. Fog starts at
// 1 to 4 m with a decay length of 4.5 to 18 m (30 to 120 bins) and covers all pixels or a band of
// six or more. Raindrops sit at 3 to 48 m, each a weak return of 4 to 25 photons over the frame
// from a small cluster of drops, present in 16 or more shots, and never in the next frame at the
// same place. Hard targets run from 51 to 300 m, with a strong near car in one pixel of ten.
function automatic kl_scene weather_scene(bit first, ref int weather_pixels);
  kl_scene scene = new();
  real sun = rng.chance(0.3) ? 2.0e-5 : rng.range(5.0e-4, 2.0e-3);
  bit foggy = rng.chance(0.6);
  bit rainy = !first && rng.chance(0.7);
  real fog_level = rng.range(1.0, 5.0);
  int fog_first = 0;
  int fog_last = LANES - 1;
  scene.fog_start  = rng.range(6.0, 25.0);
  scene.fog_length = rng.range(30.0, 120.0);
  if (rng.chance(0.4)) begin
    int band = 6 + rng.below(LANES - 5);
    fog_first = rng.below(LANES - band + 1);
    fog_last  = fog_first + band - 1;
  end
  for (int pixel = 0; pixel < LANES; pixel++) begin
    int targets = 1 + rng.below(2);
    scene.sun_rate[pixel] = sun;
    repeat (targets) begin
      real bin = rng.range(340.0, 2001.0);
      real amplitude = log_uniform(0.1, 3.0);
      scene.add_hard(pixel, bin, amplitude);
    end
    if (rng.chance(0.1)) begin
      real bin = rng.range(60.0, 330.0);
      real amplitude = log_uniform(0.5, 5.0);
      scene.add_hard(pixel, bin, amplitude);
    end
    if (foggy && pixel >= fog_first && pixel <= fog_last) begin
      scene.fog_amplitude[pixel] = fog_level * rng.range(0.85, 1.15);
    end
    if (rainy) begin
      int drops = rng.poisson(1.0);
      repeat (drops) begin
        int  shots = 16 + rng.below(FrameShots - 15);
        int  first_shot = rng.below(FrameShots - shots + 1);
        real bin = rng.range(20.0, 320.0);
        real photons = log_uniform(4.0, 25.0);
        real spread = rng.range(0.3, 1.2);
        scene.add_raindrop(pixel, bin, photons / real'(shots), first_shot, first_shot + shots - 1,
                           spread);
      end
    end
    if (scene.fog_amplitude[pixel] > 0.0 || scene.rain[pixel].size() != 0) weather_pixels++;
  end
  return scene;
endfunction

// Seeded weather frames for the fog and rain score
task automatic test_weather();
  int frames = 96;
  int weather_pixels = 0;
  void'($value$plusargs("frames=%d", frames));
  configure(16, 0, BINS - 1, 0);
  if (!$test$plusargs("class_defaults")) write_reg(REG_FILTER, WeatherFilter);
  enable();
  for (int frame = 0; frame < frames; frame++) begin
    kl_scene scene = weather_scene(frame == 0, weather_pixels);
    for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_id, 8);
  end
  $display("kl_tb: %0d weather frames with %0d weather pixels", frames, weather_pixels);
  wait_frames(frames);
  check_no_prev(frames);
  check_weather_counters();
endtask

// Dense fog over more than 100 bins in every pixel, with cars behind it in three pixels. The
// fog's noise gives 15 to 30 maxima above threshold per pixel, and each car peaks at 20 to 40,
// above the default keep level of 12.
// The pile-up correction lifts the car about threefold behind this fog, so a build without it
// gets a brighter car for the same peak.
task automatic test_fog_target();
  int car_pixels[3] = '{2, 7, 12};
  real car_bins[3];
  int frames = 2;
  real car_photons = (PILEUP_EN != 0) ? 0.6 : 1.1;
  configure(16, 0, BINS - 1, 0);
  enable();
  foreach (car_bins[index]) car_bins[index] = rng.range(400.0, 600.0);
  for (int frame = 0; frame < frames; frame++) begin
    kl_scene scene = new();
    scene.fog_start  = 10.0;
    scene.fog_length = 60.0;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      scene.sun_rate[pixel] = 1.0e-3;
      scene.fog_amplitude[pixel] = 10.0 * rng.range(0.9, 1.1);
    end
    foreach (car_pixels[index]) scene.add_hard(car_pixels[index], car_bins[index], car_photons);
    plan_frame(scene, 0);
  end
  wait_frames(frames);
  for (int frame = 0; frame < frames; frame++) begin
    foreach (car_pixels[index]) begin
      expect_car(frame, car_pixels[index], car_bins[index], 1, "car behind fog");
    end
  end
  check_no_prev(frames);
  check_weather_counters();
endtask

// Fog from 1.8 m peaking at 16 counts, with a car 12 counts high two bins behind the peak. The
// car is inside NEAR_BIN, so only its protection keeps it from being suppressed with the fog.
task automatic test_fog_merge();
  int car_pixels[3] = '{3, 8, 13};
  real fog_start = 12.0;
  int frames = 4;
  configure(16, 0, BINS - 1, 0);
  enable();
  for (int frame = 0; frame < frames; frame++) begin
    kl_scene scene = new();
    scene.fog_start  = fog_start;
    scene.fog_length = 30.0;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      scene.sun_rate[pixel] = 1.0e-3;
      scene.fog_amplitude[pixel] = 8.0;
    end
    foreach (car_pixels[index]) begin
      scene.add_hard(car_pixels[index], scene.fog_start + CarBehindFogPeak, 0.5);
    end
    plan_frame(scene, 0);
  end
  wait_frames(frames);
  for (int frame = 0; frame < frames; frame++) begin
    foreach (car_pixels[index]) begin
      expect_car(frame, car_pixels[index], fog_start + CarBehindFogPeak, 0,
                 "car two bins behind the fog peak");
    end
  end
  check_no_prev(frames);
  check_weather_counters();
endtask

// First frame after enable in rain. Four wide spray returns, each higher than the car, sit in the
// car's pixel, so that five echoes survive without a previous frame. The car at 18 m is soft by
// range and must keep its slot by protection. Frame 1 moves the spray, which is then rain.
task automatic test_rain_first();
  int car_pixel = 5;
  real car_bin = 120.0;
  real spray_bins[2][4] = '{'{140.0, 190.0, 240.0, 290.0}, '{165.0, 215.0, 265.0, 315.0}};
  int frames = 2;
  kl_record_seen_t found;
  configure(16, 0, BINS - 1, 0);
  enable();
  for (int frame = 0; frame < frames; frame++) begin
    kl_scene scene = new();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      real bin = rng.range(400.0, 1800.0);
      scene.sun_rate[pixel] = 1.0e-4;
      if (pixel == car_pixel) continue;
      scene.add_hard(pixel, bin, 1.0);
      if (rng.chance(0.5)) begin
        bin = rng.range(20.0, 320.0);
        scene.add_raindrop(pixel, bin, 0.3, 0, FrameShots - 1, 0.8);
      end
    end
    scene.add_hard(car_pixel, car_bin, 1.0);
    foreach (spray_bins[frame][index]) begin
      scene.add_raindrop(car_pixel, spray_bins[frame][index], 3.0, 0, FrameShots - 1, 5.0);
    end
    plan_frame(scene, 0);
  end
  wait_frames(frames);

  for (int frame = 0; frame < frames; frame++) begin
    expect_car(frame, car_pixel, car_bin, 1, "car in rain");
  end
  // Without the weather tests the spray is suppressed as soft, so nothing overflows
  if (find_record(0, car_pixel, found)) begin
    if (found.overflow != (WEATHER_EN != 0)) begin
      report_error($sformatf("frame 0: the car's pixel has overflow %0b", found.overflow));
    end
    for (int slot = 0; slot < found.echoes; slot++) begin
      int expected = (WEATHER_EN != 0) ? CLASS_UNCERTAIN : CLASS_SOFT;
      if (found.echo_class[slot] != expected) begin
        report_error($sformatf(
                     "frame 0: echo at bin %0d has class %0d, expected %0d",
                     found.bin[slot],
                     found.echo_class[slot],
                     expected
                     ));
      end
    end
  end
  // Noise maxima on a spray may be narrow enough to be protected, the rest must go as rain
  if (find_record(1, car_pixel, found)) begin
    foreach (spray_bins[1][index]) begin
      int slot = echo_at(found, spray_bins[1][index], SprayTolerance);
      if (slot >= 0 && !found.protect[slot]) begin
        report_error($sformatf(
                     "frame 1: the spray at %0.1f was not suppressed", spray_bins[1][index]));
      end
    end
  end
  check_no_prev(frames);
  check_weather_counters();
endtask

// Night, 20 kcps of dark counts, so the floor is 0. Each pixel gets one raindrop return per
// frame of about 6 counts and 4 bins wide, with HARD_WIDTH = 5, the default NOISE_MIN and the
// weather test's KEEP_K. Drops of one frame sit in different slots 18.75 bins apart, and no
// pixel keeps its slot into the next frame.
task automatic test_night_rain();
  int frames = 4;
  real drops[][LANES];
  real cars[LANES];
  int order[LANES];
  int previous[LANES];
  int rain_echoes = 0;
  int rain_suppressed = 0;
  logic [31:0] fog_count;
  logic [31:0] rain_count;
  configure(16, 0, BINS - 1, 0);
  write_reg(REG_CLASS_CFG, NightClassCfg);
  if (!$test$plusargs("class_defaults")) write_reg(REG_FILTER, WeatherFilter);
  enable();
  drops = new[frames];
  foreach (cars[pixel]) cars[pixel] = rng.range(400.0, 2001.0);
  for (int frame = 0; frame < frames; frame++) begin
    kl_scene scene = new();
    bit clash;
    do begin
      foreach (order[index]) order[index] = index;
      for (int index = LANES - 1; index > 0; index--) begin
        int pick = rng.below(index + 1);
        int held = order[index];
        order[index] = order[pick];
        order[pick]  = held;
      end
      clash = 0;
      if (frame > 0) foreach (order[pixel]) clash |= order[pixel] == previous[pixel];
    end while (clash);
    previous = order;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      drops[frame][pixel]   = 22.0 + 18.75 * real'(order[pixel]) + rng.range(0.0, 3.0);
      scene.sun_rate[pixel] = 2.0e-5;
      scene.add_hard(pixel, cars[pixel], 1.0);
      scene.add_raindrop(pixel, drops[frame][pixel], NightDropPhotons, 0, FrameShots - 1,
                         NightDropSpread);
    end
    plan_frame(scene, 0);
  end
  wait_frames(frames);

  for (int frame = 0; frame < frames; frame++) begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      kl_record_seen_t found;
      int slot;
      if (!find_record(frame, pixel, found)) continue;
      if (found.ambient != 0) begin
        report_error($sformatf(
                     "frame %0d pixel %0d: ambient %0d, expected 0", frame, pixel, found.ambient));
      end
      expect_car(frame, pixel, cars[pixel], 0, "car at night");
      slot = echo_at(found, drops[frame][pixel], CarTolerance);
      if (frame > 0) rain_suppressed += found.suppressed;
      if (slot < 0) continue;
      rain_echoes++;
      if (found.protect[slot]) begin
        report_error($sformatf(
                     "frame %0d pixel %0d: raindrop echo at bin %0d (width %0d) is protected",
                     frame,
                     pixel,
                     found.bin[slot],
                     found.width[slot]
                     ));
      end else if (frame > 0) begin
        report_error($sformatf(
                     "frame %0d pixel %0d: raindrop echo at bin %0d was not suppressed",
                     frame,
                     pixel,
                     found.bin[slot]
                     ));
      end
    end
  end
  read_reg(REG_FOG_COUNT, fog_count);
  read_reg(REG_RAIN_COUNT, rain_count);
  if (WEATHER_EN != 0 && (fog_count[11:0] != 0 || rain_count[11:0] == 0)) begin
    report_error($sformatf(
                 "FOG_COUNT %0d and RAIN_COUNT %0d, expected 0 and some rain",
                 fog_count[11:0],
                 rain_count[11:0]
                 ));
  end
  $display("kl_tb: %0d raindrop echoes reported, %0d echoes suppressed after the first frame",
           rain_echoes, rain_suppressed);
  check_no_prev(frames);
  check_weather_counters();
endtask

`KL_TEST(weather)
`KL_TEST(fog_target)
`KL_TEST(fog_merge)
`KL_TEST(rain_first)
`KL_TEST(night_rain)
