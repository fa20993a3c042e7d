// Weather classifier testbench: default and minimal builds side by side on the same candidates
module tb_kl_weather;
  import kl_pkg::*;

  localparam int BUILDS = 2;
  localparam int FULL = 0;
  localparam int MINIMAL = 1;
  localparam int BUDGET = 300;
  localparam int FRAME_TIMEOUT = 20000;
  localparam int RANDOM_FRAMES = 160;
  localparam int MAX_BIN = BINS - 1;
  // An engine needs thousands of cycles per pixel, and the store's write queue relies on a gap of
  // at least eight cycles between the candidate bursts of one engine.
  localparam int PIXEL_GAP = 9;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Interfaces and units under test
  kl_proc_if proc_if ();
  kl_cand_if cand0_if ();
  kl_cand_if cand1_if ();
  kl_pixrec_if pix_full_if ();
  kl_pixrec_if pix_min_if ();
  kl_stat_if stat_full_if ();
  kl_stat_if stat_min_if ();

  kl_weather #(
      .WEATHER_EN(1)
  ) u_dut_full (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (proc_if),
      .cand0(cand0_if),
      .cand1(cand1_if),
      .pix  (pix_full_if),
      .stat (stat_full_if)
  );

  kl_weather #(
      .WEATHER_EN(0)
  ) u_dut_min (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (proc_if),
      .cand0(cand0_if),
      .cand1(cand1_if),
      .pix  (pix_min_if),
      .stat (stat_min_if)
  );

  // Frame under test
  bit             frame_valid       [ LANES] [CANDS];
  kl_cand_t       frame_cand        [ LANES] [CANDS];
  int             frame_count       [ LANES];
  kl_pixel_info_t frame_info        [ LANES];
  bit             frame_prev_valid;
  int             frame_fog_k;

  // Model of the previous-frame memory
  bit             model_prev_soft   [ LANES] [CANDS];
  int             model_prev_bin    [ LANES] [CANDS];

  // Expected and received results, per build
  kl_pixel_rec_t  expect_rec        [BUILDS] [LANES];
  int             expect_fog        [BUILDS];
  int             expect_rain       [BUILDS];
  kl_pixel_rec_t  got_rec           [BUILDS] [LANES];
  int             got_count         [BUILDS];
  int             got_fog           [BUILDS];
  int             got_rain          [BUILDS];
  int             last_taken_cycle  [BUILDS];
  int             ready_percent     [BUILDS];

  int             passed = 0;
  int             failed = 0;
  int             frames_run = 0;
  int             worst_latency = 0;
  int             last_done_cycle;

  // Checks
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endfunction

  // Frame construction
  function automatic void clear_frame();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      frame_count[pixel] = 0;
      frame_info[pixel]  = '{ambient: AMBIENT_W'(pixel * 37 + 5), pileup: pixel[0]};
      for (int rank = 0; rank < CANDS; rank++) begin
        frame_valid[pixel][rank] = 1'b0;
        frame_cand[pixel][rank]  = '0;
      end
    end
  endfunction

  function automatic kl_cand_t make_cand(int bin, kl_class_e cls, bit protect, int range, int peak);
    kl_cand_t cand;
    cand.bin         = BIN_W'(bin);
    cand.frac        = FRAC_W'(bin % 200 - 100);
    cand.range       = RANGE_W'(range);
    cand.range_clamp = (range == 0);
    cand.peak        = Y_W'(peak);
    cand.intensity   = INTENSITY_W'(peak / 3 + bin);
    cand.width       = MEAS_W'((bin % 61) + 1);
    cand.rise        = MEAS_W'((bin % 29) + 1);
    cand.cls         = cls;
    cand.protect     = protect;
    return cand;
  endfunction

  function automatic void add_cand(int pixel, int bin, kl_class_e cls, bit protect, int range,
                                   int peak);
    int rank = frame_count[pixel];
    frame_valid[pixel][rank] = 1'b1;
    frame_cand[pixel][rank]  = make_cand(bin, cls, protect, range, peak);
    frame_count[pixel]++;
  endfunction

  // List order of pass 2: protected, class rank, peak, then lower bin
  function automatic logic [Y_W+2:0] list_key(kl_cand_t cand);
    logic [1:0] class_rank;
    case (cand.cls)
      CLASS_HARD: class_rank = 2'd2;
      CLASS_UNCERTAIN: class_rank = 2'd1;
      default: class_rank = 2'd0;
    endcase
    return {cand.protect, class_rank, cand.peak};
  endfunction

  function automatic bit ranks_before(kl_cand_t first, kl_cand_t second);
    if (list_key(first) != list_key(second)) begin
      return list_key(first) > list_key(second);
    end
    return first.bin <= second.bin;
  endfunction

  function automatic void sort_lists();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int pass = 0; pass < frame_count[pixel]; pass++) begin
        for (int rank = 0; rank + 1 < frame_count[pixel]; rank++) begin
          if (!ranks_before(frame_cand[pixel][rank], frame_cand[pixel][rank+1])) begin
            kl_cand_t swap = frame_cand[pixel][rank];
            frame_cand[pixel][rank]   = frame_cand[pixel][rank+1];
            frame_cand[pixel][rank+1] = swap;
          end
        end
      end
    end
  endfunction

  // Reference model, written from the classifier rules
  function automatic bit near(int first, int second);
    return (first - second <= 2) && (second - first <= 2);
  endfunction

  function automatic bit is_soft(int pixel, int rank);
    return frame_valid[pixel][rank] && (frame_cand[pixel][rank].cls == CLASS_SOFT);
  endfunction

  function automatic void model_frame();
    for (int build = 0; build < BUILDS; build++) begin
      expect_fog[build]  = 0;
      expect_rain[build] = 0;
      for (int pixel = 0; pixel < LANES; pixel++) begin
        bit            dropped  [CANDS];
        bit            uncertain[CANDS];
        int            kept     [    $];
        kl_echo_t      slot_echo[SLOTS];
        int            filled;
        kl_pixel_rec_t rec;

        kept.delete();
        rec = '0;
        rec.pixel = LANE_W'(pixel);
        rec.ambient = frame_info[pixel].ambient;
        rec.pileup = frame_info[pixel].pileup;
        rec.no_prev = !frame_prev_valid;

        for (int rank = 0; rank < CANDS; rank++) begin
          dropped[rank]   = 1'b0;
          uncertain[rank] = 1'b0;
          if (is_soft(pixel, rank)) begin
            int bin = int'(frame_cand[pixel][rank].bin);
            bit protect = frame_cand[pixel][rank].protect;
            int layer = 0;
            bit fog;
            bit rain;
            bit persists = 1'b0;
            if (build == FULL) begin
              for (int other = 0; other < LANES; other++) begin
                bit hit = 1'b0;
                for (int other_rank = 0; other_rank < CANDS; other_rank++) begin
                  if (is_soft(
                          other, other_rank
                      ) && near(
                          int'(frame_cand[other][other_rank].bin), bin
                      )) begin
                    hit = 1'b1;
                  end
                end
                layer += int'(hit);
              end
              for (int prev_rank = 0; prev_rank < CANDS; prev_rank++) begin
                if (model_prev_soft[pixel][prev_rank] && near(
                        model_prev_bin[pixel][prev_rank], bin
                    )) begin
                  persists = 1'b1;
                end
              end
              fog  = layer >= frame_fog_k;
              rain = !fog && frame_prev_valid && !persists;
              if (!protect && fog) begin
                dropped[rank] = 1'b1;
                expect_fog[build]++;
              end else if (!protect && rain) begin
                dropped[rank] = 1'b1;
                expect_rain[build]++;
              end
              uncertain[rank] = !fog && !frame_prev_valid;
            end else begin
              dropped[rank] = !protect;
            end
          end
          if (frame_valid[pixel][rank]) begin
            if (dropped[rank]) begin
              rec.suppressed++;
            end else begin
              kept.push_back(rank);
            end
          end
        end

        // Slots in list order, then in range order
        filled = (kept.size() > SLOTS) ? SLOTS : kept.size();
        rec.overflow = kept.size() > SLOTS;
        rec.echo_count = 3'(filled);
        for (int slot = 0; slot < filled; slot++) begin
          kl_cand_t cand = frame_cand[pixel][kept[slot]];
          slot_echo[slot] = '{
              bin: cand.bin,
              range_clamp: cand.range_clamp,
              protect: cand.protect,
              valid: 1'b1,
              cls: uncertain[kept[slot]] ? CLASS_UNCERTAIN : cand.cls,
              rise: cand.rise,
              width: cand.width,
              intensity: cand.intensity,
              range: cand.range
          };
        end
        for (int pass = 0; pass < filled; pass++) begin
          for (int slot = 0; slot + 1 < filled; slot++) begin
            if (slot_echo[slot].range > slot_echo[slot+1].range) begin
              kl_echo_t swap = slot_echo[slot];
              slot_echo[slot]   = slot_echo[slot+1];
              slot_echo[slot+1] = swap;
            end
          end
        end
        for (int slot = 0; slot < filled; slot++) begin
          rec.slots[slot] = slot_echo[slot];
        end
        expect_rec[build][pixel] = rec;
      end
    end
  endfunction

  function automatic void model_keep_frame();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int rank = 0; rank < CANDS; rank++) begin
        model_prev_soft[pixel][rank] = is_soft(pixel, rank);
        model_prev_bin[pixel][rank]  = int'(frame_cand[pixel][rank].bin);
      end
    end
  endfunction

  // Engine drivers: each pixel's candidates in rank order, then its summary
  typedef struct {
    bit             cand;
    bit             done;
    int             pixel;
    int             rank;
    kl_cand_t       value;
    kl_pixel_info_t info;
  } beat_t;

  task automatic drive_engine(virtual kl_cand_if vif, int engine, bit lockstep);
    beat_t beats[$];
    beat_t idle;
    idle = '{cand: 1'b0, done: 1'b0, pixel: 0, rank: 0, value: '0, info: '0};
    for (int job = 0; job < LANES / ENGINES; job++) begin
      int pixel = engine + ENGINES * job;
      int gap = lockstep ? PIXEL_GAP : $urandom_range(PIXEL_GAP, 3 * PIXEL_GAP);
      repeat (gap) beats.push_back(idle);
      for (int rank = 0; rank < frame_count[pixel]; rank++) begin
        beats.push_back('{cand: 1'b1, done: 1'b0, pixel: pixel, rank: rank,
                        value: frame_cand[pixel][rank], info: '0});
        if (!lockstep && ($urandom_range(0, 3) == 0)) begin
          repeat ($urandom_range(1, 3)) beats.push_back(idle);
        end
      end
      if (!lockstep) begin
        repeat ($urandom_range(0, 2)) beats.push_back(idle);
      end
      beats.push_back('{cand: 1'b0, done: 1'b1, pixel: pixel, rank: 0, value: '0,
                      info: frame_info[pixel]});
    end
    foreach (beats[index]) begin
      @(posedge clk);
      vif.cand_valid <= beats[index].cand;
      vif.cand_pixel <= LANE_W'(beats[index].pixel);
      vif.cand_rank  <= CAND_IDX_W'(beats[index].rank);
      vif.cand       <= beats[index].value;
      vif.done_valid <= beats[index].done;
      vif.done_pixel <= LANE_W'(beats[index].pixel);
      vif.done_info  <= beats[index].info;
    end
    @(posedge clk);
    vif.cand_valid <= 1'b0;
    vif.done_valid <= 1'b0;
  endtask

  // Result monitors
  always @(posedge clk) begin
    pix_full_if.ready <= ($urandom_range(0, 99) < ready_percent[FULL]);
    pix_min_if.ready  <= ($urandom_range(0, 99) < ready_percent[MINIMAL]);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pix_full_if.valid && pix_full_if.ready) begin
        if (got_count[FULL] < LANES) begin
          got_rec[FULL][got_count[FULL]] = pix_full_if.rec;
        end
        got_count[FULL]++;
        last_taken_cycle[FULL] = cycle;
      end
      if (pix_min_if.valid && pix_min_if.ready) begin
        if (got_count[MINIMAL] < LANES) begin
          got_rec[MINIMAL][got_count[MINIMAL]] = pix_min_if.rec;
        end
        got_count[MINIMAL]++;
        last_taken_cycle[MINIMAL] = cycle;
      end
      got_fog[FULL] += int'(stat_full_if.fog_suppressed);
      got_rain[FULL] += int'(stat_full_if.rain_suppressed);
      got_fog[MINIMAL] += int'(stat_min_if.fog_suppressed);
      got_rain[MINIMAL] += int'(stat_min_if.rain_suppressed);
    end
  end

  // One frame through both builds
  function automatic string echo_text(kl_echo_t echo);
    return $sformatf(
        "{bin %0d range %0d cls %0d valid %0d prot %0d int %0d w %0d r %0d clamp %0d}",
        echo.bin,
        echo.range,
        echo.cls,
        echo.valid,
        echo.protect,
        echo.intensity,
        echo.width,
        echo.rise,
        echo.range_clamp
    );
  endfunction

  function automatic string rec_text(kl_pixel_rec_t rec);
    string text;
    text = $sformatf(
        "pixel %0d echoes %0d overflow %0d ambient %0d suppressed %0d pileup %0d"
        , rec.pixel,
        rec.echo_count,
        rec.overflow,
        rec.ambient,
        rec.suppressed,
        rec.pileup
    );
    text = {text, $sformatf(" no_prev %0d", rec.no_prev)};
    for (int slot = 0; slot < SLOTS; slot++) begin
      text = {text, " ", echo_text(rec.slots[slot])};
    end
    return text;
  endfunction

  task automatic run_frame(string name, bit prev_valid, int fog_k, bit lockstep, int ready_full,
                           int ready_min);
    int start_cycle;
    frame_prev_valid = prev_valid;
    frame_fog_k = fog_k;
    model_frame();
    for (int build = 0; build < BUILDS; build++) begin
      got_count[build] = 0;
      got_fog[build]   = 0;
      got_rain[build]  = 0;
    end
    ready_percent[FULL] = ready_full;
    ready_percent[MINIMAL] = ready_min;

    @(posedge clk);
    proc_if.active <= 1'b1;
    proc_if.start <= 1'b1;
    proc_if.frame <= FRAME_W'(frames_run);
    proc_if.prev_valid <= prev_valid;
    proc_if.param.fog_k <= 5'(fog_k);
    @(posedge clk);
    proc_if.start <= 1'b0;

    fork
      drive_engine(cand0_if, 0, lockstep);
      drive_engine(cand1_if, 1, lockstep);
    join
    last_done_cycle = cycle;

    start_cycle = cycle;
    while ((got_count[FULL] < LANES || got_count[MINIMAL] < LANES)
           && (cycle - start_cycle < FRAME_TIMEOUT)) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    check(got_count[FULL] == LANES && got_count[MINIMAL] == LANES, $sformatf(
          "%s: 16 results from each build (got %0d and %0d)",
          name,
          got_count[FULL],
          got_count[MINIMAL]
          ));

    for (int build = 0; build < BUILDS; build++) begin
      for (int pixel = 0; pixel < LANES; pixel++) begin
        if (got_rec[build][pixel] != expect_rec[build][pixel]) begin
          check(1'b0, $sformatf(
                "%s build %0d pixel %0d\n  got    %s\n  expect %s",
                name,
                build,
                pixel,
                rec_text(
                    got_rec[build][pixel]
                ),
                rec_text(
                    expect_rec[build][pixel]
                )
                ));
        end else begin
          passed++;
        end
      end
      check(got_fog[build] == expect_fog[build], $sformatf(
            "%s build %0d fog pulses %0d expect %0d", name, build, got_fog[build], expect_fog[build]
            ));
      check(got_rain[build] == expect_rain[build], $sformatf(
            "%s build %0d rain pulses %0d expect %0d",
            name,
            build,
            got_rain[build],
            expect_rain[build]
            ));
    end

    if (ready_full == 100 && ready_min == 100) begin
      int latency = last_taken_cycle[FULL] - last_done_cycle;
      if (last_taken_cycle[MINIMAL] - last_done_cycle > latency) begin
        latency = last_taken_cycle[MINIMAL] - last_done_cycle;
      end
      if (latency > worst_latency) begin
        worst_latency = latency;
      end
      check(latency <= BUDGET, $sformatf(
            "%s: %0d cycles from the last summary to pixel 15", name, latency));
    end

    model_keep_frame();
    proc_if.active <= 1'b0;
    repeat ($urandom_range(1, 6)) @(posedge clk);
    frames_run++;
  endtask

  // Directed frames
  task automatic directed_frames();
    // No previous frame: fog at FOG_K - 1 and FOG_K pixels, protected soft echo in fog, overflow
    clear_frame();
    add_cand(0, 300, CLASS_SOFT, 1'b0, 45000, 900);
    add_cand(1, 500, CLASS_HARD, 1'b0, 75000, 900);
    add_cand(2, 900, CLASS_SOFT, 1'b0, 135000, 800);
    add_cand(3, 901, CLASS_SOFT, 1'b0, 135150, 800);
    add_cand(4, 902, CLASS_SOFT, 1'b0, 135300, 800);
    for (int pixel = 5; pixel <= 8; pixel++) begin
      add_cand(pixel, (pixel == 6) ? 1501 : (pixel == 7) ? 1502 : 1500, CLASS_SOFT, 1'b0, 225000,
               700);
    end
    for (int pixel = 10; pixel <= 12; pixel++) begin
      add_cand(pixel, 1800, CLASS_SOFT, 1'b0, 270000, 600);
    end
    add_cand(13, 1801, CLASS_SOFT, 1'b1, 270150, 600);
    add_cand(14, 110, CLASS_HARD, 1'b0, 9000, 600);
    add_cand(14, 120, CLASS_HARD, 1'b0, 3000, 500);
    add_cand(14, 130, CLASS_HARD, 1'b0, 7000, 400);
    add_cand(14, 140, CLASS_HARD, 1'b0, 3000, 300);
    add_cand(14, 150, CLASS_HARD, 1'b0, 1000, 200);
    add_cand(14, 160, CLASS_HARD, 1'b0, 500, 100);
    run_frame("no previous frame", 1'b0, 4, 1'b0, 100, 100);

    check(
        got_rec[FULL][0].echo_count == 1 && got_rec[FULL][0].slots[0].cls == CLASS_UNCERTAIN
          && got_rec[FULL][0].no_prev,
        "isolated soft without previous frame kept as uncertain");
    check(got_rec[MINIMAL][0].echo_count == 0 && got_rec[MINIMAL][0].suppressed == 1,
          "minimal build suppresses the isolated soft echo");
    check(
        got_rec[FULL][1].echo_count == 1 && got_rec[FULL][1].slots[0].cls == CLASS_HARD
          && got_rec[MINIMAL][1].echo_count == 1,
        "hard echo kept by both builds");
    for (int pixel = 2; pixel <= 4; pixel++) begin
      check(
          got_rec[FULL][pixel].echo_count == 1 && got_rec[FULL][pixel].suppressed == 0
            && got_rec[FULL][pixel].slots[0].cls == CLASS_UNCERTAIN,
          $sformatf("layer of FOG_K - 1 pixels is not fog (pixel %0d)", pixel));
    end
    for (int pixel = 5; pixel <= 8; pixel++) begin
      check(got_rec[FULL][pixel].echo_count == 0 && got_rec[FULL][pixel].suppressed == 1, $sformatf(
            "layer of FOG_K pixels is fog (pixel %0d)", pixel));
    end
    for (int pixel = 10; pixel <= 12; pixel++) begin
      check(got_rec[FULL][pixel].suppressed == 1, $sformatf(
            "fog with a protected member (pixel %0d)", pixel));
    end
    check(
        got_rec[FULL][13].echo_count == 1 && got_rec[FULL][13].slots[0].cls == CLASS_SOFT
          && got_rec[FULL][13].slots[0].protect && got_rec[FULL][13].suppressed == 0,
        "protected soft echo in fog is kept as soft");
    check(got_rec[MINIMAL][13].echo_count == 1 && got_rec[MINIMAL][13].slots[0].cls == CLASS_SOFT,
          "minimal build keeps the protected soft echo");
    check(got_fog[FULL] == 7 && got_rain[FULL] == 0, "seven fog pulses, no rain pulse");
    check(got_fog[MINIMAL] == 0 && got_rain[MINIMAL] == 0, "no pulses from the minimal build");
    check(
        got_rec[FULL][14].echo_count == 4 && got_rec[FULL][14].overflow
          && got_rec[FULL][14].slots[0].bin == 120 && got_rec[FULL][14].slots[1].bin == 140
          && got_rec[FULL][14].slots[2].bin == 130 && got_rec[FULL][14].slots[3].bin == 110,
        "overflow keeps the first four in list order, written in range order, ties in list order");
    check(
        got_rec[FULL][15].echo_count == 0 && !got_rec[FULL][15].overflow
          && got_rec[FULL][15].slots == '0 && got_rec[FULL][15].ambient == 15 * 37 + 5
          && got_rec[FULL][15].pileup,
        "empty pixel with its summary");

    // Rain with and without persistence, slot reassignment behind suppressed fog
    clear_frame();
    add_cand(0, 302, CLASS_SOFT, 1'b0, 45300, 900);
    add_cand(1, 600, CLASS_SOFT, 1'b0, 90000, 900);
    add_cand(2, 903, CLASS_SOFT, 1'b0, 135450, 900);
    add_cand(3, 903, CLASS_SOFT, 1'b0, 135450, 900);
    add_cand(5, 2000, CLASS_SOFT, 1'b1, 300000, 900);
    add_cand(6, 700, CLASS_HARD, 1'b1, 105000, 900);
    for (int pixel = 6; pixel <= 9; pixel++) begin
      for (int layer = 0; layer < 4; layer++) begin
        add_cand(pixel, 1200 + 10 * layer, CLASS_SOFT, 1'b0, 180000 + 1500 * layer, 500 - layer);
      end
    end
    add_cand(6, 1501, CLASS_SOFT, 1'b0, 225150, 100);
    for (int pixel = 10; pixel <= 12; pixel++) begin
      add_cand(pixel, 1800, CLASS_SOFT, 1'b0, 270000, 600);
    end
    add_cand(13, 1800, CLASS_HARD, 1'b0, 270000, 600);
    add_cand(14, 210, CLASS_HARD, 1'b0, 5000, 600);
    add_cand(14, 220, CLASS_HARD, 1'b0, 5000, 500);
    add_cand(14, 230, CLASS_HARD, 1'b0, 5000, 400);
    add_cand(14, 240, CLASS_UNCERTAIN, 1'b0, 5000, 300);
    add_cand(15, 1, CLASS_SOFT, 1'b0, 150, 900);
    add_cand(15, 2047, CLASS_SOFT, 1'b0, 307000, 800);
    run_frame("rain", 1'b1, 4, 1'b1, 100, 100);

    check(
        got_rec[FULL][0].echo_count == 1 && got_rec[FULL][0].slots[0].cls == CLASS_SOFT
          && !got_rec[FULL][0].no_prev,
        "soft echo with persistence is kept as soft");
    check(got_rec[FULL][1].suppressed == 1 && got_rec[FULL][1].echo_count == 0,
          "soft echo without persistence is rain");
    check(got_rec[FULL][2].suppressed == 1, "persistence three bins away does not count");
    check(got_rec[FULL][3].suppressed == 0 && got_rec[FULL][3].echo_count == 1,
          "persistence two bins away counts");
    check(got_rec[FULL][5].suppressed == 0 && got_rec[FULL][5].slots[0].protect,
          "protected rain echo is kept");
    check(
        got_rec[FULL][6].suppressed == 4 && got_rec[FULL][6].echo_count == 2
          && got_rec[FULL][6].slots[0].bin == 700 && got_rec[FULL][6].slots[1].bin == 1501,
        "suppressed fog frees its slots for later echoes");
    for (int pixel = 10; pixel <= 12; pixel++) begin
      check(got_rec[FULL][pixel].suppressed == 0 && got_rec[FULL][pixel].echo_count == 1, $sformatf(
            "hard echo does not count for fog (pixel %0d)", pixel));
    end
    check(
        got_rec[FULL][14].slots[0].bin == 210 && got_rec[FULL][14].slots[1].bin == 220
          && got_rec[FULL][14].slots[2].bin == 230 && got_rec[FULL][14].slots[3].bin == 240
          && !got_rec[FULL][14].overflow,
        "equal ranges stay in list order");
    check(got_rec[FULL][15].suppressed == 2, "rain at the first and last bins");
    check(got_fog[FULL] == 16 && got_rain[FULL] == 4, "sixteen fog and four rain pulses");

    // FOG_K at its limits
    clear_frame();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      add_cand(pixel, 1000 + pixel % 3, CLASS_SOFT, 1'b0, 150000, 800);
    end
    run_frame("sixteen pixel layer", 1'b1, 16, 1'b0, 100, 100);
    check(got_fog[FULL] == 16, "layer of 16 pixels is fog at FOG_K = 16");

    clear_frame();
    for (int pixel = 0; pixel < LANES - 1; pixel++) begin
      add_cand(pixel, 1000, CLASS_SOFT, 1'b0, 150000, 800);
    end
    add_cand(LANES - 1, 1003, CLASS_SOFT, 1'b0, 150000, 800);
    run_frame("fifteen pixel layer", 1'b1, 16, 1'b0, 100, 100);
    check(got_fog[FULL] == 0 && got_rain[FULL] == 1, "15 of FOG_K = 16 is no fog");

    clear_frame();
    add_cand(3, 900, CLASS_SOFT, 1'b1, 135000, 700);
    add_cand(3, 700, CLASS_SOFT, 1'b0, 105000, 800);
    run_frame("single pixel layer", 1'b0, 1, 1'b0, 100, 100);
    check(
        got_fog[FULL] == 1 && got_rec[FULL][3].echo_count == 1
          && got_rec[FULL][3].slots[0].cls == CLASS_SOFT,
        "every soft echo is fog at FOG_K = 1");

    // Full store, every entry soft, under backpressure and without
    clear_frame();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int rank = 0; rank < CANDS; rank++) begin
        add_cand(pixel, 40 + 250 * rank + 5 * pixel, CLASS_SOFT, rank == 7, 4000 * (8 - rank),
                 1000 - rank);
      end
    end
    sort_lists();
    run_frame("full store", 1'b0, 2, 1'b1, 100, 100);
    run_frame("full store, backpressure", 1'b1, 3, 1'b0, 30, 60);
  endtask

  // Random frames
  int layer_bin[3];

  function automatic int clamp_bin(int bin);
    return (bin < 0) ? 0 : (bin > MAX_BIN) ? MAX_BIN : bin;
  endfunction

  function automatic void random_frame();
    clear_frame();
    foreach (layer_bin[layer]) begin
      layer_bin[layer] = $urandom_range(0, MAX_BIN);
    end
    for (int pixel = 0; pixel < LANES; pixel++) begin
      int count = ($urandom_range(0, 9) == 0) ? CANDS : $urandom_range(0, CANDS);
      frame_info[pixel] = '{ambient: AMBIENT_W'($urandom), pileup: 1'($urandom)};
      for (int rank = 0; rank < count; rank++) begin
        int pick = $urandom_range(0, 99);
        kl_class_e cls = (pick < 45) ? CLASS_SOFT : (pick < 75) ? CLASS_HARD : CLASS_UNCERTAIN;
        int bin = $urandom_range(0, MAX_BIN);
        int range = ($urandom_range(
            0, 2
        ) == 0) ? 1000 * $urandom_range(
            0, 3
        ) : $urandom_range(
            0, (1 << RANGE_W) - 1
        );
        kl_cand_t cand;
        if (cls == CLASS_SOFT) begin
          int source = $urandom_range(0, 3);
          if (source < 2) begin
            bin = clamp_bin(layer_bin[$urandom_range(0, 2)] + $urandom_range(0, 6) - 3);
          end else if (source == 2) begin
            int prev_rank = $urandom_range(0, CANDS - 1);
            bin = clamp_bin(model_prev_bin[pixel][prev_rank] + $urandom_range(0, 6) - 3);
          end
        end
        cand = make_cand(bin, cls, $urandom_range(0, 4) == 0, range, $urandom_range(0, 4000));
        cand.frac = FRAC_W'($urandom);
        cand.peak = Y_W'($urandom);
        cand.intensity = INTENSITY_W'($urandom);
        cand.width = MEAS_W'($urandom);
        cand.rise = MEAS_W'($urandom);
        cand.range_clamp = 1'($urandom);
        frame_valid[pixel][rank] = 1'b1;
        frame_cand[pixel][rank] = cand;
      end
      frame_count[pixel] = count;
    end
    sort_lists();
  endfunction

  task automatic random_frames();
    for (int index = 0; index < RANDOM_FRAMES; index++) begin
      int fog_k = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 16) : $urandom_range(2, 6);
      int ready_choice = $urandom_range(0, 2);
      int ready = (ready_choice == 0) ? 100 : (ready_choice == 1) ? 70 : 20;
      random_frame();
      run_frame($sformatf("random frame %0d", index), $urandom_range(0, 3) != 0, fog_k,
                $urandom_range(0, 3) == 0, ready, (ready_choice == 0) ? 100 : 50);
    end
  endtask

  // Reset in the middle of a frame
  task automatic reset_mid_frame();
    clear_frame();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      add_cand(pixel, 100 * pixel + 3, CLASS_SOFT, 1'b0, 1000 * pixel, 50);
    end
    fork
      drive_engine(cand0_if, 0, 1'b1);
      drive_engine(cand1_if, 1, 1'b1);
      begin
        repeat (20) @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(!pix_full_if.valid && !pix_min_if.valid, "no result after a reset");
  endtask

  // Watchdog
  initial begin
    #2000000;
    $error("watchdog: the test did not finish");
    $finish;
  end

  initial begin
    proc_if.active = 1'b0;
    proc_if.start = 1'b0;
    proc_if.bank = 1'b0;
    proc_if.frame = '0;
    proc_if.span = '0;
    proc_if.prev_valid = 1'b0;
    proc_if.param = PARAM_RESET;
    cand0_if.cand_valid = 1'b0;
    cand0_if.done_valid = 1'b0;
    cand1_if.cand_valid = 1'b0;
    cand1_if.done_valid = 1'b0;
    ready_percent[FULL] = 100;
    ready_percent[MINIMAL] = 100;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int rank = 0; rank < CANDS; rank++) begin
        model_prev_soft[pixel][rank] = 1'b0;
        model_prev_bin[pixel][rank]  = 0;
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed_frames();
    random_frames();
    reset_mid_frame();
    clear_frame();
    add_cand(4, 1234, CLASS_SOFT, 1'b0, 5555, 10);
    run_frame("first frame after reset", 1'b0, 4, 1'b0, 100, 100);

    $display("tb_kl_weather: %0d frames, worst latency %0d cycles (budget %0d)", frames_run,
             worst_latency, BUDGET);
    $display("tb_kl_weather: %0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
