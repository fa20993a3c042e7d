// Top-level testbench
module kl_tb #(
    parameter int PILEUP_EN   = 1,
    parameter int WEATHER_EN  = 1,
    parameter int SNAPSHOT_EN = 1
);
  import kl_pkg::*;
  import kl_tb_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam int ResetEdges = 8;
  localparam int ShotPeriod = 700;
  localparam int ListenTimeout = 696;
  localparam int FrameShots = 64;
  localparam int ProcessTarget = 34000;
  localparam int DrainAllowance = 3 * ProcessTarget;
  localparam int QuietEdges = 2000;

  // Clock, reset and edge count
  logic            clk;
  logic            rst_n;
  longint unsigned edge_count;
  longint unsigned edge_limit = 64'd100_000;

  initial begin
    clk = 1'b0;
    edge_count = 0;
  end

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Lanes and laser
  logic [     LANES-1:0] tdc_valid;
  logic [LANES*TS_W-1:0] tdc_time;
  logic [     LANES-1:0] tdc_parity;
  logic                  shot_strobe;
  logic [ SHOT_ID_W-1:0] shot_id;
  logic                  irq;

  kl_tb_apb_if apb_bus (.clk(clk));
  kl_tb_axis_if rec_bus (.clk(clk));
  kl_tb_axis_if snap_bus (.clk(clk));

  assign apb_bus.rst_n = rst_n;
  assign rec_bus.rst_n = rst_n;
  assign snap_bus.rst_n = rst_n;
  assign apb_bus.edge_count = edge_count;
  assign rec_bus.edge_count = edge_count;
  assign snap_bus.edge_count = edge_count;

  // Design
  kl_top #(
      .PILEUP_EN  (PILEUP_EN),
      .WEATHER_EN (WEATHER_EN),
      .SNAPSHOT_EN(SNAPSHOT_EN)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tdc_valid_i  (tdc_valid),
      .tdc_time_i   (tdc_time),
      .tdc_parity_i (tdc_parity),
      .shot_strobe_i(shot_strobe),
      .shot_id_i    (shot_id),
      .psel_i       (apb_bus.psel),
      .penable_i    (apb_bus.penable),
      .pwrite_i     (apb_bus.pwrite),
      .paddr_i      (apb_bus.paddr),
      .pwdata_i     (apb_bus.pwdata),
      .pstrb_i      (apb_bus.pstrb),
      .pprot_i      (apb_bus.pprot),
      .prdata_o     (apb_bus.prdata),
      .pready_o     (apb_bus.pready),
      .pslverr_o    (apb_bus.pslverr),
      .rec_tvalid_o (rec_bus.tvalid),
      .rec_tready_i (rec_bus.tready),
      .rec_tdata_o  (rec_bus.tdata),
      .rec_tlast_o  (rec_bus.tlast),
      .snap_tvalid_o(snap_bus.tvalid),
      .snap_tready_i(snap_bus.tready),
      .snap_tdata_o (snap_bus.tdata),
      .snap_tlast_o (snap_bus.tlast),
      .irq_o        (irq)
  );

  bind kl_top kl_hist_mon u_hist_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .edge_index(kl_tb.edge_count),
      .bank0     (u_bank0_if),
      .bank1     (u_bank1_if)
  );

  // Models
  kl_rng                  rng;
  kl_stimulus             stim;
  kl_apb_master           apb;
  kl_record_checker       rec_check;
  kl_snap_checker         snap_check;
  kl_axis_sink            rec_sink;
  kl_axis_sink            snap_sink;

  string                  test_name = "smoke";
  int unsigned            seed = 1;
  int                     scene_fd = 0;
  int                     rec_fd = 0;
  int                     snap_fd = 0;
  longint unsigned        next_shot_edge = 0;
  logic             [7:0] next_id = '0;
  bit                     expect_saturation = 0;
  bit                     check_latency = 0;
  bit                     expect_snapshots = 0;

  // Set by tests that drop frames or reset in mid-test
  int                     expected_overruns = 0;
  int unsigned            expected_overrun_drops[LANES] = '{default: 0};
  int unsigned            drains_before = 0;

  // Counted before a test's STAT_CLEAR, so the counter registers no longer hold them
  int                     cleared_frames = 0;
  int                     cleared_overruns = 0;
  int unsigned            cleared_overrun_drops[LANES] = '{default: 0};

  // Inputs change at the falling edge, so each is sampled at the next rising edge
  always @(negedge clk) begin
    if (stim != null) begin
      stim.cycle(edge_count, tdc_valid, tdc_time, tdc_parity, shot_strobe, shot_id);
    end
    if (edge_count > edge_limit) $fatal(1, "watchdog: edge %0d reached", edge_count);
  end

  // Outputs stay low in reset and known outside it
  logic reset_before;
  initial reset_before = 1'b0;

  always @(posedge clk) begin
    if (reset_before && rst_n === 1'b0) begin
      if ({apb_bus.prdata, apb_bus.pready, apb_bus.pslverr, rec_bus.tvalid, rec_bus.tdata,
           rec_bus.tlast, snap_bus.tvalid, snap_bus.tdata, snap_bus.tlast, irq} !== '0) begin
        report_error($sformatf("an output is not low in reset at edge %0d", edge_count));
      end
    end else if (!reset_before && rst_n === 1'b1 && edge_count > 64'(ResetEdges)) begin
      if ($isunknown({irq, rec_bus.tvalid, snap_bus.tvalid})) begin
        report_error($sformatf("irq_o or a tvalid is unknown at edge %0d", edge_count));
      end
    end
    reset_before <= rst_n !== 1'b1;
  end

  // Waits for the falling edge before edge_index
  task automatic wait_edge(longint unsigned edge_index);
    while (edge_count < edge_index) @(negedge clk);
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data);
    longint unsigned done_edge;
    apb.write(address, data, done_edge);
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    apb.read(address, data);
  endtask

  task automatic expect_reg(logic [11:0] address, logic [31:0] mask, logic [31:0] expected,
                            string name);
    logic [31:0] data;
    apb.read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      report_error(
          $sformatf(
          "%s reads %08h, expected %08h (mask %08h)", name, data & mask, expected & mask, mask));
    end
  endtask

  // Start-up
  task automatic wait_init_done();
    logic [31:0] status;
    for (int poll = 0; poll < 1000; poll++) begin
      read_reg(REG_STATUS, status);
      if (status[0] === 1'b1) return;
    end
    $fatal(1, "STATUS.INIT_DONE did not rise");
  endtask

  task automatic configure(int spad_count, int blank_end, int range_limit, int hot_limit);
    logic [31:0] frame_cfg = '0;
    logic [31:0] window = '0;
    logic [31:0] shot_cfg = '0;
    frame_cfg[SPF_W-1:0] = SPF_W'(FrameShots);
    frame_cfg[31:16] = 16'(ListenTimeout);
    window[10:0] = 11'(blank_end);
    window[26:16] = 11'(range_limit);
    shot_cfg[7:0] = 8'(stim.tracker.skip_max);
    shot_cfg[20:16] = 5'(spad_count);
    write_reg(REG_FRAME_CFG, frame_cfg);
    write_reg(REG_WINDOW, window);
    write_reg(REG_SHOT_CFG, shot_cfg);
    write_reg(REG_HOT_CFG, 32'(hot_limit));
    write_reg(REG_IRQ_ENABLE, 32'h7f);
    stim.tracker.shots_per_frame = FrameShots;
    stim.tracker.listen_timeout = ListenTimeout;
    stim.plant.spad_count = spad_count;
    stim.tdc.deliver_limit = ListenTimeout - 1;
    stim.frame_shots = FrameShots;
  endtask

  task automatic enable();
    write_reg(REG_CTRL, 32'h1);
    next_shot_edge = edge_count + 16;
  endtask

  // Shot plans
  task automatic plan_shot(kl_scene scene, int shot_index, logic [7:0] id, int jitter);
    int period = ShotPeriod;
    if (next_shot_edge < edge_count + 2) $fatal(1, "shot planned too late");
    stim.add_shot(next_shot_edge, id, shot_index, scene);
    next_id = id + 8'd1;
    if (jitter > 0) period += rng.below(jitter + 1);
    next_shot_edge += 64'(period);
    edge_limit = next_shot_edge + 64'(2 * DrainAllowance);
  endtask

  task automatic plan_frame(kl_scene scene, int jitter);
    for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_id, jitter);
  endtask

  // Scenes
  function automatic kl_scene two_target_scene(real sun_rate);
    kl_scene scene = new();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      scene.sun_rate[pixel] = sun_rate;
      scene.add_hard(pixel, 150.0 + 97.0 * pixel + rng.uniform(), 1.5);
      scene.add_hard(pixel, 1200.0 + 41.0 * pixel + rng.uniform(), 0.8);
    end
    return scene;
  endfunction

  function automatic kl_scene random_scene();
    kl_scene scene = new();
    bit foggy = rng.chance(0.3);
    scene.fog_start  = rng.range(2.0, 30.0);
    scene.fog_length = rng.range(8.0, 60.0);
    for (int pixel = 0; pixel < LANES; pixel++) begin
      int targets = 1 + rng.below(3);
      scene.sun_rate[pixel] = rng.range(0.002, 0.08);
      for (int target = 0; target < targets; target++) begin
        real bin = rng.range(40.0, 1950.0);
        scene.add_hard(pixel, bin, rng.range(0.3, 8.0));
      end
      if (foggy) scene.fog_amplitude[pixel] = rng.range(1.0, 10.0);
      if (rng.chance(0.2)) begin
        int  first = rng.below(FrameShots - 8);
        int  last = first + 4 + rng.below(24);
        real bin = rng.range(20.0, 300.0);
        scene.add_raindrop(pixel, bin, rng.range(1.0, 5.0), first, last);
      end
    end
    return scene;
  endfunction

  // Tests
  task automatic test_smoke();
    kl_scene scene;
    check_latency = 1;
    configure(4, 0, BINS - 1, 0);
    enable();
    scene = two_target_scene(0.01);
    plan_frame(scene, 0);
  endtask

  task automatic test_frames();
    int frames = 4;
    int spad_choices[5] = '{1, 2, 4, 8, 16};
    int spad_count;
    int blank_end;
    longint unsigned window_edges[$];
    void'($value$plusargs("frames=%d", frames));
    rec_sink.ready_rate = rng.range(0.3, 0.9);
    rec_sink.stall_rate = 0.002;
    snap_sink.ready_rate = rng.range(0.5, 1.0);
    stim.tdc.parity_error_rate = 2.0e-4;
    spad_count = spad_choices[rng.below(5)];
    blank_end = rng.below(25);
    configure(spad_count, blank_end, BINS - 1 - rng.below(148), 0);
    if (SNAPSHOT_EN != 0) begin
      snap_check.pixel = rng.below(LANES);
      expect_snapshots = 1;
      write_reg(REG_SNAP_CFG, 32'h100 | 32'(snap_check.pixel));
    end
    enable();
    for (int frame = 0; frame < frames; frame++) begin
      kl_scene scene = random_scene();
      for (int shot = 0; shot < FrameShots; shot++) begin
        if (shot == FrameShots / 2) window_edges.push_back(next_shot_edge);
        plan_shot(scene, shot, next_id, 20);
      end
    end

    // New window for the next frame, written in mid-frame
    foreach (window_edges[index]) begin
      logic [31:0] window = '0;
      wait_edge(window_edges[index]);
      window[10:0]  = 11'(rng.below(25));
      window[26:16] = 11'(BINS - 1 - rng.below(148));
      write_reg(REG_WINDOW, window);
    end
  endtask

  task automatic test_burst();
    kl_scene scene;
    kl_burst burst;
    expect_saturation = 1;
    configure(16, 0, BINS - 1, 0);
    enable();
    scene = two_target_scene(0.01);

    // Frame 0: one bin, then the four bins of a word in turn and at random
    for (int shot = 0; shot < FrameShots; shot++) begin
      plan_shot((shot < 4) ? null : scene, shot, next_id, 0);
      if (shot >= 4) continue;
      burst = new();
      case (shot)
        0: burst.bin_list[0] = 500;
        1: begin
          burst.bin_list  = '{1000, 1001, 1002, 1003};
          burst.bin_count = 4;
        end
        2: begin
          burst.bin_list  = '{2044, 2045, 2046, 2047};
          burst.bin_count = 4;
          burst.shuffle   = 1;
        end
        default: begin
          burst.bin_list = '{0, 1, 2, 3};
          burst.bin_count = 4;
          burst.shuffle = 1;
          burst.offset = 1;
        end
      endcase
      stim.add_burst(burst);
    end

    // Frame 1: sixteen bursts of 256 on one bin take it to saturation
    for (int shot = 0; shot < FrameShots; shot++) begin
      plan_shot((shot < 16) ? null : scene, shot, next_id, 0);
      if (shot >= 16) continue;
      burst = new();
      burst.bin_list[0] = 1500;
      stim.add_burst(burst);
    end
  endtask

  task automatic test_skip();
    kl_scene scene;
    int shot = 0;
    int span = 0;
    configure(4, 0, BINS - 1, 0);
    enable();
    scene   = two_target_scene(0.01);
    next_id = 8'(rng.below(256));

    // Frame A: one ID skipped mid-frame
    while (span < FrameShots) begin
      logic [7:0] id = next_id + ((shot == 20) ? 8'd1 : 8'd0);
      span += (shot == 20) ? 2 : 1;
      plan_shot(scene, shot++, id, 0);
    end

    // Frame B: three IDs skipped by the strobe that would be its 63rd shot
    shot = 0;
    for (span = 0; span < FrameShots - 2; span++) plan_shot(scene, shot++, next_id, 0);
    shot = 0;
    plan_shot(scene, shot++, next_id + 8'd3, 0);

    // Frame C: a repeat, a backward ID and a jump past SKIP_MAX
    span = 1;
    while (span < FrameShots) begin
      logic [7:0] id = next_id;
      if (shot == 10) id = next_id - 8'd1;
      if (shot == 30) id = next_id - 8'd4;
      if (shot == 45) id = next_id + 8'd9;
      plan_shot(scene, shot++, id, 0);
      span++;
    end

    // Frame D: closed short by clearing ENABLE
    shot = 0;
    repeat (40) plan_shot(scene, shot++, next_id, 0);
  endtask

  // Statistics counters saturate at 4,095
  function automatic logic [31:0] stat_value(int count);
    return (count > 4095) ? 32'd4095 : 32'(count);
  endfunction

  // End of test: records, registers and bank drains
  task automatic finish_test();
    int                     frames;
    int                     expected_records;
    longint unsigned        deadline;
    longint unsigned        latency_max = 0;
    logic            [31:0] irq_status;
    bit                     parity_seen = 0;

    while (!stim.idle()) @(negedge clk);
    if (stim.tracker.waits_for_shots(edge_count)) write_reg(REG_CTRL, 32'h0);

    frames = stim.tracker.frames;
    expected_records = frames * LANES;
    deadline = stim.last_strobe_edge + 64'(ListenTimeout + DrainAllowance);
    if (deadline < edge_count + 64'(DrainAllowance / 2))
      deadline = edge_count + 64'(DrainAllowance / 2);
    while (rec_check.records < expected_records) begin
      @(negedge clk);
      if (edge_count > deadline) begin
        $fatal(1, "watchdog: %0d of %0d records by edge %0d", rec_check.records, expected_records,
               edge_count);
      end
    end
    wait_edge(edge_count + 64'(QuietEdges));
    if (rec_check.records != expected_records || rec_check.beats % RECORD_BEATS != 0) begin
      report_error(
          $sformatf(
          "%0d records (%0d beats) for %0d frames", rec_check.records, rec_check.beats, frames));
    end

    // Processing time from the last shot of a frame to its last record
    foreach (rec_check.frame_done_edge[frame]) begin
      longint unsigned latency;
      if (frame >= stim.tracker.frame_last_strobe.size()) break;
      latency = rec_check.frame_done_edge[frame] - stim.tracker.frame_last_strobe[frame];
      if (latency > latency_max) latency_max = latency;
      if (check_latency && latency > 64'(ProcessTarget)) begin
        report_error(
            $sformatf(
            "frame %0d took %0d cycles from its last shot to its last record", frame, latency));
      end
    end

    // Registers the testbench can predict alone
    expect_reg(REG_BUILD, 32'h0fff_1f07, {
               4'h0,
               12'(BINS),
               3'b000,
               5'(LANES),
               5'b00000,
               1'(SNAPSHOT_EN != 0),
               1'(WEATHER_EN != 0),
               1'(PILEUP_EN != 0)
               }, "BUILD");
    expect_reg(REG_STATUS, 32'h3, 32'h1, "STATUS");
    expect_reg(REG_FRAME_COUNT, 32'hfff, stat_value(frames - cleared_frames), "FRAME_COUNT");
    expect_reg(REG_OVERRUN_COUNT, 32'hfff, stat_value(expected_overruns - cleared_overruns),
               "OVERRUN_COUNT");
    expect_reg(REG_MISSING_COUNT, 32'hfff, 32'(stim.tracker.missing), "MISSING_COUNT");
    expect_reg(REG_DUP_COUNT, 32'hfff, 32'(stim.tracker.repeats), "DUP_COUNT");
    expect_reg(REG_ID_ERROR_COUNT, 32'hfff, 32'(stim.tracker.id_errors), "ID_ERROR_COUNT");
    if (frames > 0) expect_reg(REG_LAST_FRAME, 32'hffff, 32'(frames - 1), "LAST_FRAME");
    for (int lane = 0; lane < LANES; lane++) begin
      logic [11:0] base = REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * lane);
      int parity_errors = int'(stim.tdc.parity_errors[lane]);
      string name = $sformatf("DROP[%0d]", lane);
      if (parity_errors > 0) parity_seen = 1;
      expect_reg(base + 12'(4 * DROP_PARITY), 32'hfff, 32'(parity_errors), {name, "[parity]"});
      expect_reg(base + 12'(4 * DROP_OVERRUN), 32'hfff,
                 stat_value(int'(expected_overrun_drops[lane] - cleared_overrun_drops[lane])),
                 {name, "[overrun]"});
      expect_reg(base + 12'(4 * DROP_FIFO), 32'hfff, 32'h0, {name, "[fifo]"});
    end
    read_reg(REG_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_FRAME_DONE] !== (frames > 0) ||
        irq_status[IRQ_OVERRUN] !== (expected_overruns > 0) ||
        irq_status[IRQ_PARITY] !== parity_seen ||
        irq_status[IRQ_HOT] !== 1'b0 || irq_status[IRQ_SNAPSHOT] !== (snap_check.snapshots > 0) ||
        irq_status[IRQ_SHOT_ID] !== (stim.tracker.missing + stim.tracker.repeats +
                                     stim.tracker.id_errors > 0) ||
        (expect_saturation && irq_status[IRQ_SATURATION] !== 1'b1)) begin
      report_error($sformatf("IRQ_STATUS reads %02h", irq_status[IRQS-1:0]));
    end
    @(negedge clk);
    if (irq !== |irq_status[IRQS-1:0]) begin
      report_error($sformatf("irq_o is %0b with IRQ_STATUS %02h", irq, irq_status));
    end

    if (expect_snapshots && snap_check.snapshots != frames) begin
      report_error($sformatf("%0d snapshots for %0d frames", snap_check.snapshots, frames));
    end

    // Every bank frame drains one bank completely
    if (!u_dut.u_hist_mon.drains_complete()) report_error("a bank drain was left unfinished");
    if (u_dut.u_hist_mon.drained_banks() - drains_before != frames - expected_overruns) begin
      report_error($sformatf(
                   "%0d bank drains for %0d frames, %0d of them dropped",
                   u_dut.u_hist_mon.drained_banks() - drains_before,
                   frames,
                   expected_overruns
                   ));
    end

    rec_sink.end_hold();
    $fwrite(scene_fd, "end %0d\n", edge_count - 1);
    $display("kl_tb: test %s seed %0d: %0d frames, %0d events, %0d lost in the TDC, %0d records,",
             test_name, seed, frames, stim.tdc.events_sent, stim.tdc.lost, rec_check.records);
    $display("kl_tb: %0d snapshots, %0d bank words read, worst last-shot-to-record %0d cycles",
             snap_check.snapshots, u_dut.u_hist_mon.responses, latency_max);
  endtask

  // Test processes
  // Every test runs in an initial block of its own that starts when the reset sequence is done.
  // The coverage simulator inlines every task into the process that calls it, and one process
  // holding all tests took it over ten minutes to compile.
  bit test_go = 1'b0;
  bit test_done = 1'b0;
  int tests_started = 0;

  `define KL_TEST(NAME) \
    initial begin \
      wait (test_go); \
      if (test_name == `"NAME`") begin \
        tests_started++; \
        test_``NAME(); \
        test_done = 1'b1; \
      end \
    end

  `KL_TEST(smoke)
  `KL_TEST(frames)
  `KL_TEST(burst)
  `KL_TEST(skip)

  // Test groups
  `include "kl_tests_weather.svh"
  `include "kl_tests_control.svh"
  `include "kl_tests_corner.svh"
  `include "kl_tests_stress.svh"
  `include "kl_tests_cover.svh"

  initial begin
    string scene_name;
    string rec_name;
    string snap_name;

    rst_n = 1'b0;
    tdc_valid = '0;
    tdc_time = '0;
    tdc_parity = '0;
    shot_strobe = 1'b0;
    shot_id = '0;
    rec_bus.tready = 1'b0;
    snap_bus.tready = 1'b0;

    scene_name = "scene.txt";
    rec_name = "records.txt";
    snap_name = "snap.txt";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scene=%s", scene_name));
    void'($value$plusargs("records=%s", rec_name));
    void'($value$plusargs("snap=%s", snap_name));
    scene_fd = $fopen(scene_name, "w");
    rec_fd   = $fopen(rec_name, "w");
    snap_fd  = $fopen(snap_name, "w");
    if (scene_fd == 0 || rec_fd == 0 || snap_fd == 0) $fatal(1, "cannot open the output files");

    // One stream per process, so the scene does not depend on the simulator's scheduling
    rng = new(64'(seed));
    stim = new(rng.fork_stream(), scene_fd);
    apb = new(apb_bus, scene_fd);
    apb.tracker = stim.tracker;
    apb.idle();
    rec_check  = new();
    snap_check = new();
    rec_sink   = new(rec_bus, "rec", rec_fd, rng.fork_stream(), rec_check);
    rec_sink.hold_fd = scene_fd;
    snap_sink  = new(snap_bus, "snap", snap_fd, rng.fork_stream(), snap_check);
    fork
      rec_sink.run();
      snap_sink.run();
    join_none

    $fwrite(scene_fd, "build %0d %0d %0d\n", PILEUP_EN, WEATHER_EN, SNAPSHOT_EN);
    $fwrite(scene_fd, "seed %0d\n", seed);
    $fwrite(scene_fd, "test %s\n", test_name);
    $fwrite(scene_fd, "reset 0 %0d\n", ResetEdges - 1);
    wait_edge(64'(ResetEdges));
    rst_n = 1'b1;
    wait_init_done();

    test_go = 1'b1;
    @(posedge clk);
    if (tests_started != 1) $fatal(1, "unknown test %s", test_name);
    wait (test_done);
    finish_test();

    if (SNAPSHOT_EN == 0 && snap_sink.accepted != 0) begin
      report_error("the snapshot port sent beats in a build without it");
    end
    if (snap_check.beats % SNAP_BEATS != 0) report_error("a snapshot was left unfinished");
    $fclose(scene_fd);
    $fclose(rec_fd);
    $fclose(snap_fd);
    if (error_count == 0) begin
      $display("kl_tb: PASS test %s seed %0d at edge %0d", test_name, seed, edge_count);
    end else begin
      $display("kl_tb: FAIL test %s seed %0d with %0d errors", test_name, seed, error_count);
    end
    $finish;
  end

endmodule
