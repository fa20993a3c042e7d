// Core's own scenes in coded operation

// Weather scenes of the core's weather test
localparam real WeatherDarkSky = 2.0e-5;
localparam real WeatherSunLow = 5.0e-4;
localparam real WeatherSunHigh = 2.0e-3;

// Peak SNR as the core's ranging test takes it: the peak bin holds this share of the photons
localparam real PeakShare = 0.45;

// SNR sweep: one level per pixel in every frame, shuffled over the pixels
localparam real SweepSnrFirst = 2.0;
localparam real SweepSnrStep = 0.5;

function automatic real peak_snr(real amplitude, real sun);
  real signal = PeakShare * amplitude * FrameShots;
  return signal / $sqrt(signal + sun * FrameShots);
endfunction

// Photons per shot that give a peak SNR of snr over a background of sun per bin and shot
function automatic real amplitude_for_snr(real snr, real sun);
  real background = sun * FrameShots;
  real signal = (snr * snr + $sqrt(snr ** 4 + 4.0 * snr * snr * background)) / 2.0;
  return signal / (PeakShare * FrameShots);
endfunction

// A frame drawn as in the core's weather test. The sky runs from a dark night to 2 Mcps of sun,
// fog covers all pixels or a band of six or more, raindrops sit at 3 to 48 m in 16 or more shots
// and never come back at the same place, and hard targets run from 51 to 300 m with a strong near
// car in one pixel of ten.
function automatic kl_coded_scene coded_weather_scene(bit first, ref int weather_pixels);
  kl_coded_scene scene = new();
  real sun = rng.chance(0.3) ? WeatherDarkSky : rng.range(WeatherSunLow, WeatherSunHigh);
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
      scene.add_hard(pixel, bin, log_uniform(0.1, 3.0));
    end
    if (rng.chance(0.1)) begin
      real bin = rng.range(60.0, 330.0);
      scene.add_hard(pixel, bin, log_uniform(0.5, 5.0));
    end
    if (foggy && pixel >= fog_first && pixel <= fog_last) begin
      scene.fog_amplitude[pixel] = fog_level * rng.range(0.85, 1.15);
    end
    if (rainy) begin
      repeat (rng.poisson(1.0)) begin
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

// Hard targets of one peak SNR level per pixel, with the sun of the ranging scenes
function automatic kl_coded_scene sweep_scene();
  kl_coded_scene scene = new();
  int order[LANES];
  foreach (order[pixel]) order[pixel] = pixel;
  for (int pixel = LANES - 1; pixel > 0; pixel--) begin
    int pick = rng.below(pixel + 1);
    int held = order[pixel];
    order[pixel] = order[pick];
    order[pick] = held;
  end
  for (int pixel = 0; pixel < LANES; pixel++) begin
    real snr = SweepSnrFirst + SweepSnrStep * real'(order[pixel]);
    real sun = rng.range(0.001, 0.004);
    scene.sun_rate[pixel] = sun;
    scene.add_hard(pixel, rng.range(340.0, 2001.0), amplitude_for_snr(snr, sun));
  end
  return scene;
endfunction

function automatic bit coded_record(int frame, int pixel, output kl_record_seen_t found);
  foreach (rec_check.seen[index]) begin
    if (rec_check.seen[index].frame == frame && rec_check.seen[index].pixel == pixel) begin
      found = rec_check.seen[index];
      return 1;
    end
  end
  return 0;
endfunction

task automatic wait_coded_frames(int frames);
  while (rec_check.frames < frames) @(negedge clk);
endtask

// Only the first frame after enable goes without a previous frame
task automatic check_coded_no_prev(int frames);
  kl_record_seen_t found;
  for (int frame = 0; frame < frames; frame++) begin
    if (!coded_record(frame, 0, found)) begin
      report_error($sformatf("no record of frame %0d", frame));
    end else if (found.no_prev != (frame == 0)) begin
      report_error($sformatf("frame %0d: NO_PREV %0b", frame, found.no_prev));
    end
  end
endtask

// Suppressed echoes of the records against FOG_COUNT and RAIN_COUNT
task automatic check_coded_weather_counters();
  logic [31:0] fog_count;
  logic [31:0] rain_count;
  int suppressed = 0;
  foreach (rec_check.seen[index]) suppressed += rec_check.seen[index].suppressed;
  read_reg(REG_FOG_COUNT, fog_count);
  read_reg(REG_RAIN_COUNT, rain_count);
  if (suppressed < 4095 && int'(fog_count[11:0]) + int'(rain_count[11:0]) != suppressed) begin
    report_error($sformatf("FOG_COUNT %0d + RAIN_COUNT %0d, records suppressed %0d",
                           fog_count[11:0], rain_count[11:0], suppressed));
  end
  $display("kl_chain_tb: FOG_COUNT %0d RAIN_COUNT %0d, %0d echoes suppressed in the records",
           fog_count[11:0], rain_count[11:0], suppressed);
endtask

// Weather frames of the core's weather test, coding on
task automatic test_coded_weather();
  int frames = 96;
  int weather_pixels = 0;
  void'($value$plusargs("frames=%d", frames));
  random_code_table();
  chain_start(1, 0);
  for (int frame = 0; frame < frames; frame++) begin
    plan_frame(coded_weather_scene(frame == 0, weather_pixels));
  end
  $display("kl_chain_tb: %0d weather frames with %0d weather pixels", frames, weather_pixels);
  wait_coded_frames(frames);
  check_coded_no_prev(frames);
  check_coded_weather_counters();
endtask

// Frames of the core's ranging test, coding on. The score judges the targets kept and the range
// error, so a lost target is printed here and not flagged.
task automatic test_coded_ranging();
  int frames = 4;
  int targets = 0;
  int found = 0;
  real lowest = 1.0e9;
  kl_coded_scene scenes[$];
  void'($value$plusargs("frames=%d", frames));
  random_code_table();
  chain_start(1, 0);
  for (int frame = 0; frame < frames; frame++) begin
    kl_coded_scene scene = target_scene();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int index = 0; index < scene.hard[pixel].size(); index++) begin
        real snr = target_snr(scene, pixel, index);
        if (snr < 10.0) $fatal(1, "target below peak SNR 10");
        if (snr < lowest) lowest = snr;
      end
    end
    scenes.push_back(scene);
    plan_frame(scene);
  end
  wait_coded_frames(frames);

  // Hard echo within two bins below and one above the target, as in the core's ranging test
  foreach (scenes[frame]) begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      kl_record_seen_t seen;
      bit have = coded_record(frame, pixel, seen);
      foreach (scenes[frame].hard[pixel][index]) begin
        int target_bin = int'($floor(scenes[frame].hard[pixel][index].bin));
        bit hit = 0;
        targets++;
        for (int slot = 0; have && slot < seen.echoes; slot++) begin
          hit |= seen.echo_class[slot] == CLASS_HARD && seen.bin[slot] >= target_bin - 2 &&
              seen.bin[slot] <= target_bin + 1;
        end
        if (hit) found++;
        else begin
          $display("kl_chain_tb: frame %0d pixel %0d: no hard echo for the target at bin %0.2f",
                   frame, pixel, scenes[frame].hard[pixel][index].bin);
        end
      end
    end
  end
  $display("kl_chain_tb: ranging found %0d of %0d targets, lowest peak SNR %0.1f", found, targets,
           lowest);
endtask

// Hard targets from peak SNR 2 up in steps of 0.5, one level per pixel, coding on. +prom_k sets
// the core's PROM_K for the sweep.
task automatic test_coded_sweep();
  int frames = 128;
  void'($value$plusargs("frames=%d", frames));
  random_code_table();
  chain_start(1, 0);
  repeat (frames) plan_frame(sweep_scene());
  wait_coded_frames(frames);
endtask
