// Corner tests: event path, shot IDs, pile-up, ranging and processing time

localparam int CornerRecordBeats = LANES * RECORD_BEATS;
localparam int CornerRangeMax = (1 << RANGE_W) - 1;

// Accepted record and snapshot beats, for field checks
logic [63:0] corner_beats[$];
logic [63:0] corner_snaps[$];

always @(posedge clk) begin
  if (rst_n === 1'b1 && rec_bus.tvalid === 1'b1 && rec_bus.tready === 1'b1) begin
    corner_beats.push_back(rec_bus.tdata);
  end
  if (rst_n === 1'b1 && snap_bus.tvalid === 1'b1 && snap_bus.tready === 1'b1) begin
    corner_snaps.push_back(snap_bus.tdata);
  end
end

// Record access
function automatic logic [63:0] corner_beat(int frame, int pixel, int beat);
  int index = (frame * LANES + pixel) * RECORD_BEATS + beat;
  return (index < corner_beats.size()) ? corner_beats[index] : '0;
endfunction

function automatic int corner_field(logic [63:0] data, int lsb, int width);
  return int'((data >> lsb) & ((64'd1 << width) - 64'd1));
endfunction

function automatic void corner_expect_status(int frame, int pixel, int lsb, int width, int expected,
                                             string name);
  int seen = corner_field(corner_beat(frame, pixel, 0), lsb, width);
  if (seen != expected) begin
    report_error($sformatf(
                 "frame %0d pixel %0d: %s is %0d, expected %0d", frame, pixel, name, seen, expected
                 ));
  end
endfunction

function automatic logic [11:0] corner_drop_address(int lane, int reason);
  return REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * lane + 4 * reason);
endfunction

// Waits for the records of the first frames of the test
task automatic corner_wait_records(int frames);
  longint unsigned deadline = next_shot_edge + 64'(ListenTimeout + DrainAllowance);
  while (corner_beats.size() < frames * CornerRecordBeats) begin
    @(negedge clk);
    if (edge_count > deadline) begin
      $fatal(1, "watchdog: %0d of %0d record beats by edge %0d", corner_beats.size(),
             frames * CornerRecordBeats, edge_count);
    end
  end
endtask

// Interrupt status bits
task automatic corner_expect_irq(int source, bit expected, string when);
  logic [31:0] status;
  read_reg(REG_IRQ_STATUS, status);
  if (status[source] !== expected) begin
    report_error($sformatf(
                 "IRQ_STATUS bit %0d is %0b %s, expected %0b (edge %0d)",
                 source,
                 status[source],
                 when,
                 expected,
                 edge_count
                 ));
  end
endtask

task automatic corner_clear_irq(int source);
  write_reg(REG_IRQ_STATUS, 32'd1 << source);
endtask

task automatic corner_expect_counts(int repeats, int missing, int id_errors, string when);
  expect_reg(REG_DUP_COUNT, 32'hfff, 32'(repeats), {"DUP_COUNT ", when});
  expect_reg(REG_MISSING_COUNT, 32'hfff, 32'(missing), {"MISSING_COUNT ", when});
  expect_reg(REG_ID_ERROR_COUNT, 32'hfff, 32'(id_errors), {"ID_ERROR_COUNT ", when});
endtask

// One direct TDC event, bin and sub-bin given
function automatic void corner_event(int lane, longint unsigned edge_index, int bin, int sub,
                                     bit parity_error);
  stim.tdc.push(lane, edge_index, bin * TICKS_PER_NS + sub, parity_error);
endfunction

// Zero loss: every lane valid in every cycle of every shot window
task automatic test_zero_loss();
  localparam int ZeroLossTimeout = 1000;
  int                 frames = 2;
  kl_rng              pick;
  int unsigned        pushed = 0;
  logic        [31:0] data;
  void'($value$plusargs("frames=%d", frames));
  pick = rng.fork_stream();
  configure(16, 0, BINS - 1, 0);

  // A timeout longer than the shot period lets the next strobe close each frame, so the
  // lanes run without a gap from the first strobe to the timeout of the last frame
  write_reg(REG_FRAME_CFG, {16'(ZeroLossTimeout), 7'd0, SPF_W'(FrameShots)});
  stim.tracker.listen_timeout = ZeroLossTimeout;
  enable();

  for (int frame = 0; frame < frames; frame++) begin
    for (int shot = 0; shot < FrameShots; shot++) begin
      longint unsigned strobe = next_shot_edge;
      bit last = frame == frames - 1 && shot == FrameShots - 1;
      int cycles = last ? ZeroLossTimeout : ShotPeriod;
      int single_bin;
      int word = (shot * 37 + frame * 11 + 5) % WORDS;
      int hazard_word = 320 + (shot * 53 + frame * 7) % 180;
      int hazard_period = 1 + shot % 6;
      bit shuffle = shot[0];

      // One bin for 256 cycles, fifteen times on bin 1234 to reach 3,840
      if (shot == 0) single_bin = 0;
      else if (shot == 1) single_bin = BINS - 1;
      else if (shot <= 16) single_bin = 1234;
      else single_bin = ((frame * FrameShots + shot) * 29) % BINS;
      if (shot > 16 && single_bin == 1234) single_bin++;
      if (word == 308) word++;

      plan_shot(null, shot, next_id, 0);
      for (int offset = 0; offset < cycles; offset++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int bin;
          if (offset < 256) begin
            bin = single_bin;
          end else if (offset < 512) begin
            bin = 4 * word + (shuffle ? pick.below(4) : (offset + lane) % 4);
          end else if (offset < 608) begin
            bin = 4 * (hazard_word + offset % hazard_period) + lane % 4;
          end else begin
            bin = pick.below(BINS);
          end
          corner_event(lane, strobe + 64'(offset), bin, pick.below(TICKS_PER_NS), 1'b0);
          pushed++;
        end
      end
    end
  end

  corner_wait_records(frames);
  if (stim.tdc.events_sent != pushed || stim.tdc.lost != 0) begin
    report_error($sformatf(
                 "%0d of %0d events driven, %0d lost", stim.tdc.events_sent, pushed, stim.tdc.lost
                 ));
  end

  // No drop of any reason on any lane, no saturated bin
  for (int lane = 0; lane < LANES; lane++) begin
    for (int reason = 0; reason < DROP_REASONS; reason++) begin
      expect_reg(corner_drop_address(lane, reason), 32'hfff, 32'h0, $sformatf(
                 "DROP[%0d][%0d]", lane, reason));
    end
  end
  read_reg(REG_IRQ_STATUS, data);
  if (data[IRQ_SATURATION] !== 1'b0 || data[IRQ_OVERRUN] !== 1'b0) begin
    report_error($sformatf("IRQ_STATUS reads %02h after lossless frames", data[IRQS-1:0]));
  end
  for (int frame = 0; frame < frames; frame++) begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      corner_expect_status(frame, pixel, ST_DROPS_LSB, CNT_W, 0, "DROPS");
      corner_expect_status(frame, pixel, ST_OVERRUN_BIT, 1, 0, "OVERRUN");
    end
  end
  $display("kl_tb: zero_loss drove %0d events in %0d frames", pushed, frames);
endtask

// Shot IDs: frozen, corrupted, backward and oversized skips
task automatic test_ids();
  kl_scene scene;
  int shot = 0;
  logic [7:0] expected_id;
  longint unsigned frame_start[$];
  longint unsigned gap_edge[2];
  // Shot-ID flags of each frame as {LONG, ID_ERROR, SKIP, REPEAT}
  logic [3:0] flags[12] = '{
      4'b0001,
      4'b0001,
      4'b0100,
      4'b0011,
      4'b0100,
      4'b0100,
      4'b0010,
      4'b0000,
      4'b0000,
      4'b1010,
      4'b0000,
      4'b0100
  };
  logic [31:0] shot_cfg;

  stim.tracker.skip_max = 4;
  configure(4, 0, BINS - 1, 0);
  enable();
  scene = two_target_scene(0.005);

  // Frames 0 and 1: one ID frozen over 84 strobes
  frame_start.push_back(next_shot_edge);
  repeat (FrameShots) plan_shot(scene, shot++, 8'h5a, 0);
  frame_start.push_back(next_shot_edge);
  repeat (20) plan_shot(scene, shot++, 8'h5a, 0);
  repeat (FrameShots - 20) plan_shot(scene, shot++, next_id, 0);

  // Frame 2: one bit from 3 to 7 flipped, two ID errors
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    if (index == 10) begin
      expected_id = next_id;
      plan_shot(scene, shot++, expected_id ^ (8'd1 << (3 + rng.below(5))), 0);
      next_id = expected_id + 8'd1;
    end else begin
      plan_shot(scene, shot++, next_id, 0);
    end
  end

  // Frame 3: bit 0 of an odd ID flipped, a repeat and then a skip of one
  frame_start.push_back(next_shot_edge);
  begin
    bit flipped = 0;
    for (int index = 0; index < FrameShots - 1; index++) begin
      if (index >= 10 && !flipped && next_id[0]) begin
        expected_id = next_id;
        plan_shot(scene, shot++, expected_id ^ 8'd1, 0);
        next_id = expected_id + 8'd1;
        flipped = 1;
      end else begin
        plan_shot(scene, shot++, next_id, 0);
      end
    end
  end

  // Frame 4: backward ID. Frame 5: skip of SKIP_MAX + 1. Frame 6: skip of SKIP_MAX
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    plan_shot(scene, shot++, (index == 10) ? next_id - 8'd3 : next_id, 0);
  end
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    plan_shot(scene, shot++, (index == 10) ? next_id + 8'd5 : next_id, 0);
  end
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots - 4; index++) begin
    plan_shot(scene, shot++, (index == 10) ? next_id + 8'd4 : next_id, 0);
  end

  // Frames 7 and 8: a backward ID and a repeat on the closing strobe are not counted
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    plan_shot(scene, shot++, (index == 0) ? next_id - 8'd7 : next_id, 0);
  end
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    plan_shot(scene, shot++, (index == 0) ? next_id - 8'd1 : next_id, 0);
  end

  // Frame 9 with SKIP_MAX = 255: a backward ID is a skip of 253 that closes it long
  // The gap lets frame 8 drain, so frame 10 finds a free bank
  gap_edge[0] = next_shot_edge + 64'(ListenTimeout);
  next_shot_edge += 64'(ProcessTarget);
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < 10; index++) plan_shot(scene, shot++, next_id, 0);
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    plan_shot(scene, shot++, (index == 0) ? next_id - 8'd3 : next_id, 0);
  end

  // Frame 11 with SKIP_MAX = 0: a skip of one is an ID error
  gap_edge[1] = next_shot_edge + 64'(ListenTimeout);
  next_shot_edge += 64'(ProcessTarget);
  frame_start.push_back(next_shot_edge);
  for (int index = 0; index < FrameShots; index++) begin
    plan_shot(scene, shot++, (index == 10) ? next_id + 8'd1 : next_id, 0);
  end

  // Counters and the interrupt along the way
  wait_edge(frame_start[2] + 64'(5 * ShotPeriod + 100));
  corner_expect_counts(82, 0, 0, "after the frozen ID");
  corner_expect_irq(IRQ_SHOT_ID, 1, "after repeats");
  corner_clear_irq(IRQ_SHOT_ID);
  corner_expect_irq(IRQ_SHOT_ID, 0, "after its clear");
  wait_edge(frame_start[2] + 64'(20 * ShotPeriod + 100));
  corner_expect_counts(82, 0, 2, "after a flipped bit");
  corner_expect_irq(IRQ_SHOT_ID, 1, "after ID errors");
  wait_edge(frame_start[7] + 64'(5 * ShotPeriod + 100));
  corner_expect_counts(83, 5, 4, "after skips");
  wait_edge(frame_start[8] + 64'(5 * ShotPeriod + 100));
  corner_expect_counts(83, 5, 4, "after closing strobes");

  wait_edge(gap_edge[0] + 64'd100);
  void'(stim.tracker.waits_for_shots(edge_count));
  stim.tracker.skip_max = 255;
  shot_cfg = {11'd0, 5'd4, 8'd0, 8'd255};
  write_reg(REG_SHOT_CFG, shot_cfg);
  wait_edge(frame_start[10] + 64'(5 * ShotPeriod + 100));
  corner_expect_counts(83, 258, 4, "after a skip of 253");

  wait_edge(gap_edge[1] + 64'd100);
  void'(stim.tracker.waits_for_shots(edge_count));
  stim.tracker.skip_max = 0;
  shot_cfg = {11'd0, 5'd4, 8'd0, 8'd0};
  write_reg(REG_SHOT_CFG, shot_cfg);

  // Records of all twelve frames
  corner_wait_records(12);
  corner_expect_counts(83, 258, 5, "at the end");
  if (stim.tracker.frames != 12) begin
    report_error($sformatf("the shot plan gives %0d frames, not 12", stim.tracker.frames));
  end
  for (int frame = 0; frame < 12; frame++) begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      corner_expect_status(frame, pixel, ST_REPEAT_BIT, 1, flags[frame][0], "REPEAT");
      corner_expect_status(frame, pixel, ST_SKIP_BIT, 1, flags[frame][1], "SKIP");
      corner_expect_status(frame, pixel, ST_ID_ERROR_BIT, 1, flags[frame][2], "ID_ERROR");
      corner_expect_status(frame, pixel, ST_LONG_BIT, 1, flags[frame][3], "LONG");
      corner_expect_status(frame, pixel, ST_SHORT_BIT, 1, 0, "SHORT");
      corner_expect_status(frame, pixel, ST_FRAME_LSB, FRAME_W, frame, "FRAME");
    end
  end
endtask

// Parity errors on every lane, in and out of frames
task automatic test_parity_all();
  kl_scene         scene;
  kl_rng           pick;
  longint unsigned strobes    [    $];
  longint unsigned base;
  int              frames = 2;
  int              directed   [LANES];

  pick = rng.fork_stream();
  configure(4, 0, BINS - 1, 0);
  stim.tdc.parity_error_rate = 0.01;
  corner_expect_irq(IRQ_PARITY, 0, "before any event");
  enable();
  next_shot_edge += 64'd200;

  // Before the first frame: every lane in error in one cycle, then lane l with l more errors
  base = edge_count + 10;
  foreach (directed[lane]) begin
    corner_event(lane, base, pick.below(1 << (TS_W - TS_FRAC_W)), pick.below(8), 1'b1);
    corner_event(lane, base + 1, pick.below(BINS), 0, 1'b0);
    for (int extra = 0; extra < lane; extra++) begin
      corner_event(lane, base + 2 + 64'(extra), pick.below(BINS), pick.below(8), 1'b1);
    end
    directed[lane] = lane + 1;
  end

  scene = two_target_scene(0.01);
  for (int frame = 0; frame < frames; frame++) begin
    for (int shot = 0; shot < FrameShots; shot++) begin
      strobes.push_back(next_shot_edge);
      plan_shot(scene, shot, next_id, 0);
    end
  end

  wait_edge(base + 20);
  corner_expect_irq(IRQ_PARITY, 1, "after the first errors");
  corner_clear_irq(IRQ_PARITY);
  corner_expect_irq(IRQ_PARITY, 0, "after its clear");

  // After each strobe, errors past the plant's last detection: in the frame, between
  // frames and on the strobe edge of the next frame
  foreach (strobes[index]) begin
    longint unsigned strobe = strobes[index];
    int shot = index % FrameShots;
    wait_edge(strobe + 1);
    if (shot < FrameShots - 1) begin
      int lane = shot % LANES;
      for (int extra = 0; extra <= shot / LANES; extra++) begin
        corner_event(lane, strobe + 64'(693 + extra), pick.below(1 << (TS_W - TS_FRAC_W)),
                     pick.below(8), 1'b1);
        directed[lane]++;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        corner_event(lane, strobe + 64'(ListenTimeout - 2), pick.below(BINS), pick.below(8), 1'b1);
        corner_event(lane, strobe + 64'(ListenTimeout + 1), pick.below(BINS), pick.below(8), 1'b1);
        directed[lane] += 2;
        if (index + 1 < strobes.size()) begin
          corner_event(lane, strobes[index+1], pick.below(BINS), pick.below(8), 1'b1);
          directed[lane]++;
        end
      end
    end
  end

  corner_wait_records(frames);
  for (int lane = 0; lane < LANES; lane++) begin
    int total = int'(stim.tdc.parity_errors[lane]);
    if (total <= directed[lane]) begin
      report_error($sformatf("lane %0d had no parity error on a plant event", lane));
    end
    expect_reg(corner_drop_address(lane, DROP_PARITY), 32'hfff, 32'(total), $sformatf(
               "DROP[%0d][parity]", lane));
  end
  corner_expect_irq(IRQ_PARITY, 1, "at the end");
endtask

// Hot lanes: masked for the rest of the frame, free again in the next
task automatic test_hot();
  kl_scene scene;
  kl_rng pick;
  longint unsigned strobes[$];
  int hot_lanes[4] = '{3, 8, -1, 5};
  int limit = 600;
  // Expected drop registers of the directed lanes: lane, parity, window, hot
  int drops[7][4] = '{
      '{3, 6, 6, 400},
      '{5, 0, 0, 1},
      '{6, 0, 0, 0},
      '{7, 10, 10, 0},
      '{8, 1, 0, 1},
      '{9, 1, 0, 0},
      '{10, 0, 1, 0}
  };

  pick = rng.fork_stream();
  configure(4, 0, BINS - 1, limit);
  enable();

  // Plant on all lanes except the directed ones, well under the limit
  scene = new();
  for (int pixel = 0; pixel < LANES; pixel++) begin
    if (pixel inside {3, 5, 6, 7, 8, 9, 10}) continue;
    scene.sun_rate[pixel] = 0.002;
    scene.add_hard(pixel, 400.0 + 90.0 * pixel + pick.uniform(), 1.0);
  end
  for (int frame = 0; frame < 4; frame++) begin
    for (int shot = 0; shot < FrameShots; shot++) begin
      strobes.push_back(next_shot_edge);
      plan_shot((frame < 3) ? scene : null, shot, next_id, 0);
    end
  end

  // Frame 0: lane 3 turns hot at its 601st event in shot 24, then errors and misses
  for (int shot = 0; shot < 40; shot++) begin
    longint unsigned strobe = strobes[shot];
    for (int event_index = 0; event_index < 25; event_index++) begin
      corner_event(3, strobe + 64'(2 + event_index), pick.below(BINS), pick.below(8), 1'b0);
    end
    if (shot >= 30 && shot < 36) begin
      corner_event(3, strobe + 64'd40, pick.below(BINS), pick.below(8), 1'b1);
      corner_event(3, strobe + 64'd41, BINS + pick.below(BINS), pick.below(8), 1'b0);
    end
  end

  // Frame 1: lane 3 under the limit, lane 7 at it with errors and misses, lane 8 one over
  for (int shot = 0; shot < 26; shot++) begin
    longint unsigned strobe = strobes[FrameShots+shot];
    if (shot < 20) begin
      for (int event_index = 0; event_index < 25; event_index++) begin
        corner_event(3, strobe + 64'(2 + event_index), pick.below(BINS), pick.below(8), 1'b0);
      end
    end
    if (shot < 24) begin
      for (int event_index = 0; event_index < 25; event_index++) begin
        corner_event(7, strobe + 64'(2 + event_index), pick.below(BINS), pick.below(8), 1'b0);
        corner_event(8, strobe + 64'(2 + event_index), pick.below(BINS), pick.below(8), 1'b0);
      end
    end
    if (shot >= 5 && shot < 15) begin
      corner_event(7, strobe + 64'd40, pick.below(BINS), pick.below(8), 1'b1);
      corner_event(7, strobe + 64'd41, BINS + pick.below(BINS), pick.below(8), 1'b0);
    end
    if (shot == 24) corner_event(8, strobe + 64'd2, pick.below(BINS), pick.below(8), 1'b0);
    if (shot == 25) corner_event(8, strobe + 64'd2, pick.below(BINS), pick.below(8), 1'b1);
  end

  // Frame 2, limit off: lane 3 takes 2,000 events
  for (int shot = 0; shot < 40; shot++) begin
    longint unsigned strobe = strobes[2*FrameShots+shot];
    for (int event_index = 0; event_index < 50; event_index++) begin
      corner_event(3, strobe + 64'(2 + event_index), pick.below(BINS), pick.below(8), 1'b0);
    end
  end

  // Frame 3, limit 1: only counted events make a lane hot
  corner_event(5, strobes[3*FrameShots+3] + 64'd2, pick.below(BINS), 0, 1'b0);
  corner_event(5, strobes[3*FrameShots+7] + 64'd2, pick.below(BINS), 0, 1'b0);
  corner_event(6, strobes[3*FrameShots+3] + 64'd2, pick.below(BINS), 0, 1'b0);
  corner_event(9, strobes[3*FrameShots+3] + 64'd2, pick.below(BINS), 0, 1'b1);
  corner_event(9, strobes[3*FrameShots+4] + 64'd2, pick.below(BINS), 0, 1'b0);
  corner_event(10, strobes[3*FrameShots+3] + 64'd2, BINS + pick.below(BINS), 0, 1'b0);
  corner_event(10, strobes[3*FrameShots+4] + 64'd2, pick.below(BINS), 0, 1'b0);

  // Interrupt: set once when a lane turns hot
  wait_edge(strobes[10] + 64'd100);
  corner_expect_irq(IRQ_HOT, 0, "before lane 3 reaches the limit");
  wait_edge(strobes[26] + 64'd100);
  corner_expect_irq(IRQ_HOT, 1, "after lane 3 turned hot");
  corner_clear_irq(IRQ_HOT);
  corner_expect_irq(IRQ_HOT, 0, "after its clear");
  wait_edge(strobes[45] + 64'd100);
  corner_expect_irq(IRQ_HOT, 0, "with lane 3 still masked");
  wait_edge(strobes[FrameShots+20] + 64'd100);
  corner_expect_irq(IRQ_HOT, 0, "in frame 1 under the limit");
  wait_edge(strobes[FrameShots+30] + 64'd100);
  corner_expect_irq(IRQ_HOT, 1, "after lane 8 turned hot");
  corner_clear_irq(IRQ_HOT);
  write_reg(REG_HOT_CFG, 32'd0);
  wait_edge(strobes[2*FrameShots+5] + 64'd100);
  write_reg(REG_HOT_CFG, 32'd1);
  wait_edge(strobes[2*FrameShots+50] + 64'd100);
  corner_expect_irq(IRQ_HOT, 0, "with the limit off");
  wait_edge(strobes[3*FrameShots+10] + 64'd100);
  corner_expect_irq(IRQ_HOT, 1, "after lane 5 turned hot");
  corner_clear_irq(IRQ_HOT);
  corner_expect_irq(IRQ_HOT, 0, "after its last clear");

  corner_wait_records(4);
  for (int frame = 0; frame < 4; frame++) begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      corner_expect_status(frame, pixel, ST_HOT_BIT, 1, int'(pixel == hot_lanes[frame]), "HOT");
    end
  end
  foreach (drops[row]) begin
    int lane = drops[row][0];
    expect_reg(corner_drop_address(lane, DROP_PARITY), 32'hfff, 32'(drops[row][1]), $sformatf(
               "DROP[%0d][parity]", lane));
    expect_reg(corner_drop_address(lane, DROP_WINDOW), 32'hfff, 32'(drops[row][2]), $sformatf(
               "DROP[%0d][window]", lane));
    expect_reg(corner_drop_address(lane, DROP_HOT), 32'hfff, 32'(drops[row][3]), $sformatf(
               "DROP[%0d][hot]", lane));
  end
  for (int lane = 0; lane < LANES; lane++) begin
    if (lane inside {3, 5, 6, 7, 8, 9, 10}) continue;
    expect_reg(corner_drop_address(lane, DROP_HOT), 32'hfff, 32'd0, $sformatf("DROP[%0d][hot]", lane
               ));
  end
endtask

// BLANK_END and RANGE_LIMIT at and across their limits
task automatic test_window_limits();
  localparam int Frames = 8;
  localparam int Probes = 18;
  int windows[Frames][2] = '{
      '{0, 2047},
      '{2047, 2047},
      '{0, 0},
      '{1000, 1000},
      '{1500, 500},
      '{1, 2046},
      '{2047, 0},
      '{64, 1023}
  };
  int probes[Probes] = '{
      0,
      1,
      2,
      499,
      500,
      501,
      999,
      1000,
      1001,
      1499,
      1500,
      1501,
      2045,
      2046,
      2047,
      2048,
      2049,
      4095
  };
  int lane_drops[LANES];
  int frame_drops[Frames][LANES];
  int pending[LANES];
  longint unsigned strobes[$];
  longint unsigned base;
  kl_rng pick;

  pick = rng.fork_stream();
  configure(4, windows[0][0], windows[0][1], 0);
  enable();
  next_shot_edge += 64'd40;
  foreach (lane_drops[lane]) begin
    lane_drops[lane] = 0;
    pending[lane] = 0;
    foreach (frame_drops[frame]) frame_drops[frame][lane] = 0;
  end

  // Events with no frame open count in the next frame's record
  base = edge_count + 4;
  for (int lane = 0; lane < LANES; lane++) begin
    for (int index = 0; index <= lane % 3; index++) begin
      corner_event(lane, base + 64'(index), 1000, 0, 1'b0);
      lane_drops[lane]++;
      pending[lane]++;
    end
  end

  for (int frame = 0; frame < Frames; frame++) begin
    int blank_end = windows[frame][0];
    int range_limit = windows[frame][1];
    for (int shot = 0; shot < FrameShots; shot++) begin
      longint unsigned strobe = next_shot_edge;
      strobes.push_back(strobe);
      plan_shot(null, shot, next_id, 0);
      for (int lane = 0; lane < LANES; lane++) begin
        // The strobe edge already belongs to the frame
        int first_bin = (shot == 0) ? range_limit : pick.below(BINS + 64);
        int count = 0;
        if (shot == 0) begin
          frame_drops[frame][lane] = pending[lane];
          pending[lane] = 0;
        end
        corner_event(lane, strobe, first_bin, pick.below(8), 1'b0);
        if (first_bin < blank_end || first_bin > range_limit || first_bin >= BINS) count++;

        // Probes in every fourth shot keep the drop counters below saturation
        if (shot % 4 == lane % 4) begin
          foreach (probes[index]) begin
            int bin = probes[index];
            corner_event(lane, strobe + 64'(2 + index), bin, (index + lane) % 2 == 0 ? 0 : 7, 1'b0);
            if (bin < blank_end || bin > range_limit || bin >= BINS) count++;
          end
        end

        // Last edge of the frame and the first after it
        if (shot == FrameShots - 1) begin
          corner_event(lane, strobe + 64'(ListenTimeout - 1), blank_end, 0, 1'b0);
          corner_event(lane, strobe + 64'(ListenTimeout), blank_end, 0, 1'b0);
          pending[lane]++;
          if (blank_end > range_limit) count++;
        end
        frame_drops[frame][lane] += count;
        lane_drops[lane] += count + ((shot == FrameShots - 1) ? 1 : 0);
      end
    end
  end

  // Each window is written in the middle of the frame before
  for (int frame = 1; frame < Frames; frame++) begin
    logic [31:0] window = '0;
    wait_edge(strobes[(frame-1)*FrameShots+5] + 64'd100);
    window[10:0]  = 11'(windows[frame][0]);
    window[26:16] = 11'(windows[frame][1]);
    write_reg(REG_WINDOW, window);
  end

  corner_wait_records(Frames);
  for (int lane = 0; lane < LANES; lane++) begin
    if (lane_drops[lane] >= int'(STAT_MAX)) report_error("window drops saturate the counter");
    expect_reg(corner_drop_address(lane, DROP_WINDOW), 32'hfff, 32'(lane_drops[lane]), $sformatf(
               "DROP[%0d][window]", lane));
    expect_reg(corner_drop_address(lane, DROP_PARITY), 32'hfff, 32'd0, $sformatf(
               "DROP[%0d][parity]", lane));
    expect_reg(corner_drop_address(lane, DROP_HOT), 32'hfff, 32'd0, $sformatf("DROP[%0d][hot]", lane
               ));
  end
  for (int frame = 0; frame < Frames; frame++) begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      corner_expect_status(frame, pixel, ST_DROPS_LSB, CNT_W, frame_drops[frame][pixel], "DROPS");
    end
  end
endtask

// Full sun on one SPAD, then a bin saturated by 400 shots on 16 SPADs
task automatic test_sun_pileup();
  localparam int LongShots = 400;
  kl_scene                sun_scene;
  kl_scene                bright_scene;
  real                    targets              [LANES] [2];
  longint unsigned        strobes              [    $];
  longint unsigned        gap;
  logic            [31:0] frame_cfg = '0;
  logic            [31:0] shot_cfg = '0;
  bit                     saturated = 0;
  int                     protected_echoes = 0;
  int                     saturated_pixel = 0;

  expect_saturation = 1;
  configure(1, 0, BINS - 1, 0);
  enable();

  // Frame 0: sun from 0.005 to 0.3 photons per ns, pixel 15 dark with a weak target
  sun_scene = new();
  for (int pixel = 0; pixel < LANES - 1; pixel++) begin
    sun_scene.sun_rate[pixel] = 0.005 * (1.34 ** pixel);
    targets[pixel][0] = 30.0 + 25.0 * pixel + rng.uniform();
    targets[pixel][1] = 900.0 + 40.0 * pixel + rng.uniform();
    sun_scene.add_hard(pixel, targets[pixel][0], 0.6);
    sun_scene.add_hard(pixel, targets[pixel][1], 1.5);
  end
  targets[LANES-1][0] = 700.3;
  targets[LANES-1][1] = 700.3;
  sun_scene.add_hard(LANES - 1, targets[LANES-1][0], 0.2);
  for (int shot = 0; shot < FrameShots; shot++) begin
    strobes.push_back(next_shot_edge);
    plan_shot(sun_scene, shot, next_id, 0);
  end

  // Frame 1: 400 shots, 16 SPADs, a strong target in the even pixels
  gap = next_shot_edge;
  next_shot_edge += 64'd1000;
  bright_scene = new();
  for (int pixel = 0; pixel < LANES; pixel++) begin
    if (pixel % 2 == 0) begin
      bright_scene.sun_rate[pixel] = 0.002;
      bright_scene.add_hard(pixel, 1000.5 + 37.0 * pixel, 100.0);
    end else begin
      bright_scene.sun_rate[pixel] = 0.02;
      bright_scene.add_hard(pixel, 300.0 + 20.0 * pixel + rng.uniform(), 3.0);
    end
  end
  for (int shot = 0; shot < LongShots; shot++) plan_shot(bright_scene, shot, next_id, 0);

  // Parameters of frame 1, written while frame 0 runs
  wait_edge(strobes[5] + 64'd100);
  frame_cfg[SPF_W-1:0] = SPF_W'(LongShots);
  frame_cfg[31:16] = 16'(ListenTimeout);
  shot_cfg[7:0] = 8'(stim.tracker.skip_max);
  shot_cfg[20:16] = 5'd16;
  write_reg(REG_FRAME_CFG, frame_cfg);
  write_reg(REG_SHOT_CFG, shot_cfg);
  if (SNAPSHOT_EN != 0) begin
    snap_check.pixel = saturated_pixel;
    write_reg(REG_SNAP_CFG, 32'h100 | 32'(saturated_pixel));
  end

  // The shot model follows at the gap between the frames
  wait_edge(gap + 64'd200);
  void'(stim.tracker.waits_for_shots(edge_count));
  if (stim.tracker.open) report_error("frame 0 is still open in the shot plan at the gap");
  stim.tracker.shots_per_frame = LongShots;
  stim.frame_shots = LongShots;
  stim.plant.spad_count = 16;

  // Frame 0: pile-up in every sunlit pixel, none in the dark one, no saturation
  corner_wait_records(1);
  corner_expect_irq(IRQ_SATURATION, 0, "after the sunlit frame");
  for (int pixel = 0; pixel < LANES; pixel++) begin
    corner_expect_status(0, pixel, ST_PILEUP_BIT, 1, int'(PILEUP_EN != 0 && pixel < LANES - 1),
                         "PILEUP");
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [63:0] echo = corner_beat(0, pixel, 1 + slot);
      int bin = corner_field(echo, EC_BIN_LSB, BIN_W);
      bit near = 0;
      if (!echo[EC_VALID_BIT] || !echo[EC_PROTECT_BIT]) continue;
      protected_echoes++;
      foreach (targets[pixel][index]) begin
        if (bin >= int'(targets[pixel][index]) - 3 && bin <= int'(targets[pixel][index]) + 3)
          near = 1;
      end
      if (!near) begin
        report_error($sformatf("pixel %0d: protected echo at bin %0d, no target there", pixel, bin
                     ));
      end
    end
  end
  $display("kl_tb: sun_pileup frame 0 has %0d protected echoes", protected_echoes);

  // Frame 1: a bin at 4,095
  corner_wait_records(2);
  corner_expect_irq(IRQ_SATURATION, 1, "after the 400-shot frame");
  if (SNAPSHOT_EN != 0) begin
    for (int wait_cycles = 0; wait_cycles < 4 * SNAP_BEATS; wait_cycles++) begin
      if (corner_snaps.size() >= SNAP_BEATS) break;
      @(negedge clk);
    end
    if (corner_snaps.size() != SNAP_BEATS) begin
      report_error($sformatf("%0d snapshot beats, expected %0d", corner_snaps.size(), SNAP_BEATS));
    end
    for (int beat = 1; beat < corner_snaps.size(); beat++) begin
      for (int k = 0; k < BINS_PER_WORD; k++) begin
        if (corner_snaps[beat][16*k+:CNT_W] == CNT_MAX) saturated = 1;
      end
    end
    if (!saturated) report_error("no bin of the snapshot reads 4,095");
  end
endtask

// RANGE_OFFSET and RANGE_SCALE at their limits
task automatic test_range_limits();
  localparam int Frames = 7;
  logic [31:0] settings[Frames] = '{
      32'h7fff_95e5,
      32'h8000_ffff,
      32'h0000_ffff,
      32'h7fff_0000,
      32'h8000_0000,
      32'h3e80_95e5,
      32'hfff8_95e5
  };
  int clamped[Frames];
  int valid[Frames];
  longint unsigned strobes[$];
  kl_scene scene;

  configure(16, 0, BINS - 1, 0);
  write_reg(REG_RANGE_CFG, settings[0]);
  enable();
  scene = new();
  for (int pixel = 0; pixel < LANES; pixel++) begin
    scene.sun_rate[pixel] = 0.003;
    scene.add_hard(pixel, 340.0 + 100.0 * pixel + rng.uniform(), 4.0);
    scene.add_hard(pixel, 1700.0 + 15.0 * pixel + rng.uniform(), 4.0);
  end
  scene.add_hard(0, 0.6, 6.0);
  scene.add_hard(1, 1.4, 6.0);
  for (int frame = 0; frame < Frames; frame++) begin
    for (int shot = 0; shot < FrameShots; shot++) begin
      strobes.push_back(next_shot_edge);
      plan_shot(scene, shot, next_id, 0);
    end
  end
  for (int frame = 1; frame < Frames; frame++) begin
    wait_edge(strobes[(frame-1)*FrameShots+5] + 64'd100);
    write_reg(REG_RANGE_CFG, settings[frame]);
  end

  // Every echo within the range that its bin allows, clamped where the formula leaves 20 bits
  corner_wait_records(Frames);
  for (int frame = 0; frame < Frames; frame++) begin
    longint scale = longint'(settings[frame][15:0]);
    longint offset = longint'($signed(settings[frame][31:16]));
    clamped[frame] = 0;
    valid[frame]   = 0;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [63:0] echo = corner_beat(frame, pixel, 1 + slot);
        longint bin = longint'(corner_field(echo, EC_BIN_LSB, BIN_W));
        longint range = longint'(corner_field(echo, EC_RANGE_LSB, RANGE_W));
        bit clamp = echo[EC_CLAMP_BIT];
        longint low = ((bin * 256 - 128 - 16 * offset) * scale) >>> 15;
        longint high = ((bin * 256 + 128 - 16 * offset) * scale) >>> 15;
        bit good;
        if (!echo[EC_VALID_BIT]) continue;
        valid[frame]++;
        clamped[frame] += int'(clamp);
        if (high < 0) good = clamp && range == 0;
        else if (low > CornerRangeMax) good = clamp && range == CornerRangeMax;
        else if (clamp)
          good = (range == 0 && low < 0) || (range == CornerRangeMax && high > CornerRangeMax);
        else good = range >= low && range <= high && range <= CornerRangeMax;
        if (!good) begin
          report_error($sformatf(
                       "frame %0d pixel %0d: bin %0d gives range %0d clamp %0b, allowed %0d to %0d",
                       frame,
                       pixel,
                       bin,
                       range,
                       clamp,
                       low,
                       high
                       ));
        end
      end
    end
    $display("kl_tb: range_limits frame %0d RANGE_CFG %08h: %0d echoes, %0d clamped", frame,
             settings[frame], valid[frame], clamped[frame]);
  end
  if (clamped[0] == 0 || clamped[0] != valid[0])
    report_error("frame 0 should clamp every echo to 0");
  if (clamped[1] == 0) report_error("frame 1 should clamp echoes to 1,048,575");
  if (clamped[2] + clamped[3] + clamped[4] != 0) report_error("frames 2 to 4 should not clamp");
  if (clamped[5] == 0 || clamped[5] == valid[5]) report_error("frame 5 should clamp some echoes");
endtask

// Hard targets of peak SNR 10 or more over all pixels, up to bin 2,001
task automatic test_ranging();
  int  frames = 4;
  int  truth_frame     [$];
  int  truth_pixel     [$];
  real truth_bin       [$];
  real snr_min = 1.0e9;
  int  targets = 0;
  int  found = 0;
  void'($value$plusargs("frames=%d", frames));
  configure(16, 0, BINS - 1, 0);
  enable();

  for (int frame = 0; frame < frames; frame++) begin
    kl_scene scene = new();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      int  count = 1 + rng.below(2);
      real sun = rng.range(0.001, (count == 1) ? 0.004 : 0.0015);
      scene.sun_rate[pixel] = sun;
      for (int target = 0; target < count; target++) begin
        // Peak bin holds at least 45 % of the photons, background per bin is sun x shots
        real bin = (count == 1) ? rng.range(
            340.0, 2001.0
        ) : (target == 0 ? rng.range(
            340.0, 1100.0
        ) : rng.range(
            1200.0, 2001.0
        ));
        real amplitude = rng.range(4.0, 6.0);
        real signal = 0.45 * amplitude * FrameShots;
        real snr = signal / $sqrt(signal + sun * FrameShots);
        if (snr < snr_min) snr_min = snr;
        scene.add_hard(pixel, bin, amplitude);
        truth_frame.push_back(frame);
        truth_pixel.push_back(pixel);
        truth_bin.push_back(bin);
        targets++;
      end
    end
    plan_frame(scene, 0);
  end

  corner_wait_records(frames);
  foreach (truth_bin[index]) begin
    int frame = truth_frame[index];
    int pixel = truth_pixel[index];
    int target_bin = int'($floor(truth_bin[index]));
    bit hit = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [63:0] echo = corner_beat(frame, pixel, 1 + slot);
      int bin = corner_field(echo, EC_BIN_LSB, BIN_W);
      if (echo[EC_VALID_BIT] && corner_field(
              echo, EC_CLASS_LSB, 2
          ) == CLASS_HARD && bin >= target_bin - 2 && bin <= target_bin + 1)
        hit = 1;
    end
    if (hit) found++;
    else begin
      report_error($sformatf(
                   "frame %0d pixel %0d: no hard echo for the target at bin %0.2f",
                   frame,
                   pixel,
                   truth_bin[index]
                   ));
    end
  end
  $display("kl_tb: ranging found %0d of %0d targets, lowest peak SNR %0.1f", found, targets,
           snr_min);
endtask

// Processing time with eight soft candidates in every pixel
task automatic test_worst_time();
  localparam int Frames = 4;
  localparam int Returns = 11;
  kl_rng pick;
  int    offsets[LANES];
  check_latency = 1;
  pick = rng.fork_stream();
  configure(16, 0, BINS - 1, 0);
  // The widest baseline window, so that every wide return stays a soft candidate
  write_reg(REG_DETECT_CFG, 32'd32);
  if (SNAPSHOT_EN != 0) begin
    snap_check.pixel = pick.below(LANES);
    expect_snapshots = 1;
    write_reg(REG_SNAP_CFG, 32'h100 | 32'(snap_check.pixel));
  end
  enable();
  foreach (offsets[lane]) offsets[lane] = 7 * lane + pick.below(3);

  // Frames 0 and 1 repeat one set of wide returns per pixel, frame 2 has them all on the
  // same bins (a fog layer), frame 3 adds counting noise to them
  for (int frame = 0; frame < Frames; frame++) begin
    longint unsigned strobes[$];
    int events[LANES][$];
    for (int lane = 0; lane < LANES; lane++) begin
      int shift = (frame == 2) ? 0 : offsets[lane];
      for (int index = 0; index < Returns; index++) begin
        real centre = 360.0 + 150.0 * index + shift;
        real sigma = 7.0 + (index % 4);
        for (int bin = int'(centre) - 40; bin <= int'(centre) + 40; bin++) begin
          real mean = 64.0 * $exp(
              -((bin - centre) ** 2) / (2.0 * sigma * sigma)
          ) / (2.5066283 * sigma);
          int count = (frame == 3) ? pick.poisson(mean) : int'($floor(mean + 0.5));
          repeat (count) events[lane].push_back(bin);
        end
      end
    end
    for (int shot = 0; shot < FrameShots; shot++) begin
      strobes.push_back(next_shot_edge);
      plan_shot(null, shot, next_id, 0);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      foreach (events[lane][index]) begin
        longint unsigned strobe = strobes[index*FrameShots/events[lane].size()];
        corner_event(lane, strobe + 64'd2, events[lane][index], pick.below(8), 1'b0);
      end
    end
  end
  // Eight soft survivors overflow the slots, and the fog layer takes all eight
  corner_wait_records(Frames);
  for (int pixel = 0; pixel < LANES; pixel++) begin
    for (int frame = 0; frame < 3; frame++) begin
      if (WEATHER_EN != 0 && frame < 2) begin
        corner_expect_status(frame, pixel, ST_ECHOES_LSB, 3, SLOTS, "ECHOES");
        corner_expect_status(frame, pixel, ST_OVERFLOW_BIT, 1, 1, "OVERFLOW");
      end else begin
        corner_expect_status(frame, pixel, ST_ECHOES_LSB, 3, 0, "ECHOES");
        corner_expect_status(frame, pixel, ST_SUPPRESSED_LSB, 4, CANDS, "SUPPRESSED");
      end
    end
  end
endtask

`KL_TEST(zero_loss)
`KL_TEST(ids)
`KL_TEST(parity_all)
`KL_TEST(hot)
`KL_TEST(window_limits)
`KL_TEST(sun_pileup)
`KL_TEST(range_limits)
`KL_TEST(ranging)
`KL_TEST(worst_time)
