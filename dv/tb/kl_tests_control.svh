// Control tests: overrun, frame tokens, ENABLE, snapshot stalls, reset and registers

// Keeps the status beat of every record for the frame-level checks
class kl_ctl_rec_checker extends kl_record_checker;
  logic [63:0] status_beats[$];

  virtual function void beat(longint unsigned edge_index, logic [63:0] data, bit last);
    if (beats % RECORD_BEATS == 0) status_beats.push_back(data);
    super.beat(edge_index, data, last);
  endfunction

  function int count_bit(int frame, int bit_index);
    int count = 0;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      int index = frame * LANES + pixel;
      if (index < status_beats.size() && status_beats[index][bit_index]) count++;
    end
    return count;
  endfunction
endclass

typedef int unsigned ctl_lane_count_t[LANES];

localparam logic [31:0] CtlWindowReset = 32'h07ff_0000;
localparam int CtlRequirementCycles = 34000;
localparam int CtlInitCycles = 512;

kl_ctl_rec_checker ctl_records;
kl_frame_tracker ctl_tracker;
bit ctl_monitor_on = 0;
bit ctl_enable = 0;
longint unsigned ctl_init_edge = 0;
int ctl_frames_seen = 0;
logic [31:0] ctl_window = CtlWindowReset;
logic [31:0] ctl_frame_window[int];
ctl_lane_count_t ctl_pass[int];
int unsigned ctl_window_drops[LANES];
int unsigned ctl_parity_drops[LANES];
int ctl_beat_limit = -1;
int ctl_tokens_max = 0;
logic ctl_irq_last = 1'b0;
longint unsigned ctl_irq_rises[$];
longint unsigned ctl_irq_falls[$];

// Event bookkeeping from the ports alone: frames, windows and drop reasons (hot check off)
function automatic void ctl_monitor_reset(longint unsigned last_reset_edge);
  ctl_tracker = new();
  ctl_tracker.shots_per_frame = 64;
  ctl_tracker.listen_timeout = 700;
  ctl_tracker.skip_max = 4;
  ctl_enable = 0;
  ctl_init_edge = last_reset_edge + 1 + 64'(CtlInitCycles);
  ctl_frames_seen = 0;
  ctl_window = CtlWindowReset;
  ctl_frame_window.delete();
  ctl_pass.delete();
  ctl_window_drops = '{default: 0};
  ctl_parity_drops = '{default: 0};
endfunction

function automatic void ctl_observe(longint unsigned edge_index);
  kl_frame_tracker tracker = ctl_tracker;
  logic [11:0] address = {apb_bus.paddr[11:2], 2'b00};
  logic [31:0] data = apb_bus.pwdata;

  // Strobe first, the edge's events belong to the state after it
  tracker.expire(edge_index);
  if (shot_strobe === 1'b1) begin
    tracker.enabled = ctl_enable && edge_index >= ctl_init_edge;
    tracker.strobe(edge_index, shot_id);
  end
  if (tracker.frames != ctl_frames_seen) begin
    ctl_frames_seen = tracker.frames;
    ctl_frame_window[tracker.frames-1] = ctl_window;
    ctl_pass[tracker.frames-1] = '{default: 0};
  end

  for (int lane = 0; lane < LANES; lane++) begin
    logic [TS_W-1:0] stamp;
    logic [11:0] bin;
    logic [31:0] window;
    if (tdc_valid[lane] !== 1'b1) continue;
    stamp = tdc_time[lane*TS_W+:TS_W];
    bin = 12'(stamp >> TS_FRAC_W);
    window = tracker.open ? ctl_frame_window[tracker.frames-1] : CtlWindowReset;
    if (^{tdc_parity[lane], stamp}) ctl_parity_drops[lane]++;
    else if (!tracker.open || bin > 12'(BINS - 1) || bin < 12'(window[10:0]) ||
             bin > 12'(window[26:16]))
      ctl_window_drops[lane]++;
    else ctl_pass[tracker.frames-1][lane]++;
  end

  // A completed write counts for later edges
  if (apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pwrite === 1'b1 &&
      apb_bus.pready === 1'b1 && apb_bus.pslverr === 1'b0 && apb_bus.pstrb == 4'hf) begin
    case (address)
      REG_CTRL: begin
        ctl_enable = data[0];
        if (!data[0]) tracker.set_enable(edge_index, 1'b0);
        if (data[1]) begin
          ctl_window_drops = '{default: 0};
          ctl_parity_drops = '{default: 0};
        end
      end
      REG_FRAME_CFG: begin
        tracker.shots_per_frame = int'(data[SPF_W-1:0]);
        tracker.listen_timeout  = (data[31:16] == 0) ? 1 : int'(data[31:16]);
      end
      REG_SHOT_CFG: tracker.skip_max = int'(data[7:0]);
      REG_WINDOW: ctl_window = data;
      default: ;
    endcase
  end
endfunction

always @(posedge clk) begin
  if (ctl_monitor_on) begin
    if (rst_n !== 1'b1) ctl_monitor_reset(edge_count);
    else ctl_observe(edge_count);
  end
end

// Interrupt edges
always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (irq === 1'b1 && ctl_irq_last !== 1'b1) ctl_irq_rises.push_back(edge_count);
    if (irq === 1'b0 && ctl_irq_last === 1'b1) ctl_irq_falls.push_back(edge_count);
  end
  ctl_irq_last = irq;
end

// Stops the record sink once it has taken the given number of beats
always @(negedge clk) begin
  if (ctl_beat_limit >= 0 && rec_sink != null && rec_sink.accepted >= ctl_beat_limit) begin
    rec_sink.ready_rate = 0.0;
    rec_sink.stall_rate = 0.0;
  end
end

// Common start
task automatic ctl_start();
  ctl_records = new();
  rec_check = ctl_records;
  rec_sink.consumer = ctl_records;
  ctl_monitor_reset(0);
  ctl_init_edge  = 0;
  ctl_monitor_on = 1;
endtask

function automatic void ctl_extend_watchdog(longint unsigned edges);
  if (edge_limit < edge_count + edges) edge_limit = edge_count + edges;
endfunction

function automatic void ctl_set_frame_shots(int shots);
  stim.tracker.shots_per_frame = shots;
  stim.frame_shots = shots;
endfunction

task automatic ctl_frame_cfg(int shots);
  logic [31:0] frame_cfg = '0;
  frame_cfg[SPF_W-1:0] = SPF_W'(shots);
  frame_cfg[31:16] = 16'(ListenTimeout);
  write_reg(REG_FRAME_CFG, frame_cfg);
  ctl_set_frame_shots(shots);
endtask

// A write whose access phase ends exactly at the given edge
task automatic ctl_write_at(longint unsigned edge_index, logic [11:0] address, logic [31:0] data);
  longint unsigned done_edge;
  if (edge_count + 2 > edge_index) $fatal(1, "write to %03h planned too late", address);
  wait_edge(edge_index - 2);
  apb.write(address, data, done_edge);
  if (done_edge != edge_index) begin
    report_error($sformatf(
                 "write to %03h ended at edge %0d, not %0d", address, done_edge, edge_index));
  end
endtask

// APB transfer with any strobes; not logged, so only for accesses that change nothing
task automatic ctl_apb_raw(bit write, logic [11:0] address, logic [31:0] wdata, logic [3:0] strobes,
                           output logic [31:0] rdata, output bit slverr);
  @(negedge clk);
  apb_bus.psel = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite = write;
  apb_bus.paddr = address;
  apb_bus.pwdata = wdata;
  apb_bus.pstrb = strobes;
  apb_bus.pprot = 3'b000;
  @(negedge clk);
  apb_bus.penable = 1'b1;
  @(posedge clk);
  if (apb_bus.pready !== 1'b1) report_error($sformatf("no pready for %03h", address));
  rdata  = apb_bus.prdata;
  slverr = apb_bus.pslverr;
  @(negedge clk);
  apb.idle();
endtask

task automatic ctl_read_tokens(output int tokens);
  logic [31:0] status;
  read_reg(REG_STATUS, status);
  tokens = int'(status[7:4]);
  if (tokens > ctl_tokens_max) ctl_tokens_max = tokens;
  if (tokens > TOKEN_BOUND) begin
    report_error($sformatf("STATUS.TOKENS reads %0d at edge %0d", tokens, edge_count));
  end
endtask

// Waits for every record of the planned shots
task automatic ctl_settle(bit poll_tokens = 0);
  int expected;
  longint unsigned deadline;
  longint unsigned next_poll = 0;
  while (!stim.idle()) begin
    @(negedge clk);
    if (poll_tokens && edge_count >= next_poll) begin
      int tokens;
      ctl_read_tokens(tokens);
      next_poll = edge_count + 400;
    end
  end
  if (stim.tracker.waits_for_shots(edge_count)) write_reg(REG_CTRL, 32'h0);
  expected = stim.tracker.frames * LANES;
  if (ctl_tracker.frames != stim.tracker.frames) begin
    report_error($sformatf(
                 "the port monitor saw %0d frames open, the planner %0d",
                 ctl_tracker.frames,
                 stim.tracker.frames
                 ));
  end
  deadline = edge_count + 64'(ListenTimeout + 2 * DrainAllowance);
  ctl_extend_watchdog(64'(ListenTimeout + 3 * DrainAllowance));
  while (rec_check.records < expected) begin
    @(negedge clk);
    if (poll_tokens && edge_count >= next_poll) begin
      int tokens;
      ctl_read_tokens(tokens);
      next_poll = edge_count + 400;
    end
    if (edge_count > deadline) begin
      $fatal(1, "watchdog: %0d of %0d records by edge %0d", rec_check.records, expected,
             edge_count);
    end
  end
endtask

// Dropped frames as the records flag them, and the overrun drops they imply
task automatic ctl_take_overruns(output int dropped[$]);
  dropped.delete();
  expected_overruns = 0;
  expected_overrun_drops = '{default: 0};
  for (int frame = 0; frame < int'(ctl_records.frames); frame++) begin
    int flagged = ctl_records.count_bit(frame, ST_OVERRUN_BIT);
    if (flagged != 0 && flagged != LANES) begin
      report_error($sformatf("frame %0d has %0d of 16 records flagged OVERRUN", frame, flagged));
    end
    if (flagged == 0) continue;
    dropped.push_back(frame);
    expected_overruns++;
    for (int lane = 0; lane < LANES; lane++) begin
      expected_overrun_drops[lane] += ctl_pass[frame][lane];
    end
  end
endtask

task automatic ctl_expect_drop_counters();
  for (int lane = 0; lane < LANES; lane++) begin
    logic [11:0] base = REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * lane);
    expect_reg(base + 12'(4 * DROP_WINDOW), 32'hfff, 32'(ctl_window_drops[lane]), $sformatf(
               "DROP[%0d][window]", lane));
    expect_reg(base + 12'(4 * DROP_PARITY), 32'hfff, 32'(ctl_parity_drops[lane]), $sformatf(
               "DROP[%0d][parity]", lane));
  end
endtask

// Frames whose every record has the status bit set, the others none
task automatic ctl_expect_flag(int frame, int bit_index, bit value, string name);
  int seen = ctl_records.count_bit(frame, bit_index);
  if (seen != (value ? LANES : 0)) begin
    report_error(
        $sformatf(
        "frame %0d: %0d records with %s, expected %0d", frame, seen, name, value ? LANES : 0));
  end
endtask

function automatic logic [31:0] ctl_window_value(int blank_end, int range_limit);
  logic [31:0] window = '0;
  window[10:0]  = 11'(blank_end);
  window[26:16] = 11'(range_limit);
  return window;
endfunction

// Quiet scene: about 300 events per lane in a 64-shot frame
function automatic kl_scene ctl_scene();
  return two_target_scene(0.001);
endfunction

// Single-shot returns strong enough to give echoes with 16 SPADs
function automatic kl_scene ctl_bright_scene();
  kl_scene scene = new();
  for (int pixel = 0; pixel < LANES; pixel++) begin
    scene.sun_rate[pixel] = 0.002;
    scene.add_hard(pixel, 400.0 + 83.0 * pixel + rng.uniform(), 14.0);
  end
  return scene;
endfunction

// Output held from the first frame on, so the later frames find no free bank
task automatic test_overrun_apb();
  kl_scene scene;
  int frames = 7;
  longint unsigned open_edge[7];
  logic [31:0] range_cfg;
  logic [31:0] window;
  logic [31:0] data;
  int dropped[$];

  ctl_start();
  configure(4, 0, BINS - 1, 0);
  rec_sink.ready_rate = 0.0;
  enable();
  scene = ctl_scene();
  for (int frame = 0; frame < frames; frame++) begin
    open_edge[frame] = next_shot_edge;
    for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_id, 20);
  end

  // Written with the opening strobe of frame 1: frame 2 takes it
  window = ctl_window_value(8 + rng.below(24), 1900 + rng.below(100));
  ctl_write_at(open_edge[1], REG_WINDOW, window);

  // Mid frame 1, for frame 2
  range_cfg = 32'h0;
  range_cfg[15:0] = 16'(38373 - 200 + rng.below(400));
  range_cfg[31:16] = 16'(-8 - 8 + rng.below(17));
  ctl_write_at(open_edge[1] + 20 * ShotPeriod, REG_RANGE_CFG, range_cfg);

  // Both banks were free for frames 0 and 1
  wait_edge(open_edge[1] + 40 * ShotPeriod);
  expect_reg(REG_OVERRUN_COUNT, 32'hfff, 32'h0, "OVERRUN_COUNT in frame 1");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_OVERRUN, 32'h0, "IRQ_STATUS.OVERRUN in frame 1");
  expect_reg(REG_STATUS, 32'h2, 32'h2, "STATUS.FRAME_OPEN in frame 1");

  // Mid frame 3, for frame 4
  window = ctl_window_value(rng.below(10), 2000 + rng.below(48));
  ctl_write_at(open_edge[3] + 30 * ShotPeriod, REG_WINDOW, window);

  // Release in frame 4, once the hold has dropped a frame
  wait_edge(open_edge[4] + 32 * ShotPeriod);
  read_reg(REG_OVERRUN_COUNT, data);
  if (data[11:0] == 0) report_error("the output hold dropped no frame by frame 4");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_OVERRUN, 32'h1 << IRQ_OVERRUN,
             "IRQ_STATUS.OVERRUN after the hold");
  if (ctl_records.records != 0) report_error("records left while the output was held");
  rec_sink.ready_rate = rng.range(0.5, 1.0);
  rec_sink.stall_rate = 0.001;

  // Written with the opening strobe of frame 5: frame 6 takes it
  window = ctl_window_value(30 + rng.below(20), 1850 + rng.below(150));
  ctl_write_at(open_edge[5], REG_WINDOW, window);

  ctl_settle();
  ctl_take_overruns(dropped);
  if (dropped.size() == 0 || dropped[0] < 2) begin
    report_error($sformatf("frames 0 and 1 must hold the banks, dropped: %p", dropped));
  end
  ctl_expect_drop_counters();
endtask

// Output held into overrun, released in the last frame, then the laser stops
task automatic test_overrun_release();
  kl_scene scene;
  int frames = 5 + rng.below(2);
  int release_shot = 8 + rng.below(48);
  longint unsigned last_open;
  int dropped[$];

  ctl_start();
  configure(4, 0, BINS - 1, 0);
  rec_sink.ready_rate = 0.0;
  enable();
  scene = ctl_scene();
  for (int frame = 0; frame < frames; frame++) begin
    if (frame == frames - 1) last_open = next_shot_edge;
    for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_id, 20);
  end

  wait_edge(last_open + 64'(release_shot * ShotPeriod));
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_OVERRUN, 32'h1 << IRQ_OVERRUN,
             "IRQ_STATUS.OVERRUN before the release");
  rec_sink.ready_rate = rng.range(0.3, 1.0);
  rec_sink.stall_rate = 0.002;

  // The last run never ends, its closed frames must still leave
  ctl_settle();
  ctl_take_overruns(dropped);
  if (dropped.size() == 0 || dropped[$] != frames - 1) begin
    report_error($sformatf("the last frame must be dropped, dropped: %p", dropped));
  end
  ctl_expect_drop_counters();
  $display("kl_tb: %0d frames, release at shot %0d of the last, dropped %p", frames, release_shot,
           dropped);
endtask

// One shot per frame: spaced beyond the processing target first, then back to back
task automatic test_one_shot();
  kl_scene scene;
  int spaced = 5;
  int packed_frames = 60;
  int dropped[$];
  logic [31:0] data;

  ctl_start();
  configure(16, 0, BINS - 1, 0);
  write_reg(REG_PILEUP_CFG, 32'h2);
  ctl_frame_cfg(1);
  enable();
  scene = ctl_bright_scene();
  for (int frame = 0; frame < spaced; frame++) begin
    plan_shot(scene, 0, next_id, 0);
    next_shot_edge += 64'(CtlRequirementCycles + 2000 - ShotPeriod);
  end

  // No frame of the spaced part may wait for a bank
  wait_edge(next_shot_edge - 1000);
  read_reg(REG_OVERRUN_COUNT, data);
  if (data[11:0] != 0) report_error($sformatf("%0d overruns with spaced frames", data[11:0]));

  for (int frame = 0; frame < packed_frames; frame++) plan_shot(scene, 0, next_id, 0);
  ctl_settle(1);
  ctl_take_overruns(dropped);
  foreach (dropped[index]) begin
    if (dropped[index] < spaced)
      report_error($sformatf("spaced frame %0d dropped", dropped[index]));
  end
  if (dropped.size() == 0) report_error("back-to-back one-shot frames dropped no frame");
  for (int frame = 0; frame < spaced; frame++) begin
    longint unsigned latency = ctl_records.frame_done_edge[frame] -
        stim.tracker.frame_last_strobe[frame];
    if (latency > 64'(CtlRequirementCycles)) begin
      report_error($sformatf("spaced frame %0d took %0d cycles", frame, latency));
    end
  end
  ctl_expect_drop_counters();
  $display("kl_tb: %0d frames, %0d dropped, at most %0d tokens seen", stim.tracker.frames,
           dropped.size(), ctl_tokens_max);
endtask

// Slow sink and four-shot frames: tokens run 3, frame 4, run 5, frame 6, run 7 at once
task automatic test_token_five();
  kl_scene scene;
  int tokens;
  int dropped[$];
  int expected_dropped[$] = '{2, 4, 6};
  longint unsigned deadline;
  longint unsigned last_open;

  ctl_start();
  configure(4, 0, BINS - 1, 0);
  ctl_frame_cfg(4);
  rec_sink.ready_rate = rng.range(0.3, 0.7);

  // Frames are counted from 1 here and numbered from 0 in the records.
  // Frame 1 and four records of frame 2, so frame 2 fits the output FIFO and run 3 does not.
  ctl_beat_limit = (LANES + 4) * RECORD_BEATS;
  enable();
  scene = two_target_scene(0.004);

  // Frames 1 to 3 back to back: 3 finds both banks held
  repeat (12) plan_shot(scene, 0, next_id, 0);

  // Frame 4 once frame 1 has left, frame 5 right after it
  deadline = edge_count + 64'(DrainAllowance);
  while (ctl_records.records < LANES) begin
    @(negedge clk);
    if (edge_count > deadline) $fatal(1, "frame 1 did not leave by edge %0d", edge_count);
  end
  next_shot_edge = edge_count + 16;
  repeat (8) plan_shot(scene, 0, next_id, 0);
  ctl_read_tokens(tokens);

  // Frames 6 and 7 once the sink has stalled in frame 2
  deadline = edge_count + 64'(DrainAllowance);
  while (rec_sink.accepted < ctl_beat_limit) begin
    @(negedge clk);
    if (edge_count > deadline) $fatal(1, "frame 2 did not leave by edge %0d", edge_count);
  end
  wait_edge(edge_count + 2000);
  ctl_read_tokens(tokens);
  next_shot_edge = edge_count + 16;
  repeat (4) plan_shot(scene, 0, next_id, 0);
  last_open = next_shot_edge;
  repeat (4) plan_shot(scene, 0, next_id, 0);

  // Five tokens once frame 7 has opened, and still after it closed
  wait_edge(last_open + 100);
  ctl_read_tokens(tokens);
  if (tokens != TOKEN_BOUND) begin
    report_error($sformatf("STATUS.TOKENS reads %0d with frame 7 open, expected 5", tokens));
  end
  wait_edge(last_open + 64'(4 * ShotPeriod + ListenTimeout + 1000));
  ctl_read_tokens(tokens);
  if (tokens != TOKEN_BOUND) begin
    report_error($sformatf("STATUS.TOKENS reads %0d after frame 7, expected 5", tokens));
  end
  if (rec_sink.accepted > ctl_beat_limit + 1) begin
    report_error($sformatf("the sink took %0d beats while stalled", rec_sink.accepted));
  end

  // Release
  ctl_beat_limit = -1;
  rec_sink.ready_rate = rng.range(0.3, 0.9);
  ctl_settle(1);
  ctl_take_overruns(dropped);
  if (dropped != expected_dropped) begin
    report_error($sformatf("dropped frames %p, expected %p", dropped, expected_dropped));
  end
  ctl_expect_drop_counters();
  $display("kl_tb: dropped %p, at most %0d tokens seen", dropped, ctl_tokens_max);
endtask

// One-shot frames with the record sink stopped. Frames 0 and 2 take bank 0, frame 1 bank 1, where
// it stays because its records do not fit the output FIFO behind frame 0's. Frames 3 to 65,537
// come one per cycle and fill a run to RUN_MAX, and the strobes after them are held back until
// the sink has taken frame 1.
localparam int RunMax = 65535;
localparam int RunFirst = 3;
localparam int RunBankWait = 40000;
localparam int RunHeldAtOnce = 3;

function automatic void run_event(longint unsigned edge_index, int lane, int bin);
  stim.tdc.push(lane, edge_index, bin * TICKS_PER_NS, 1'b0);
endfunction

function automatic void run_frame_limit(int frames);
  stim.tracker.frame_limit = frames;
  ctl_tracker.frame_limit = frames;
endfunction

function automatic int run_drops(int frame, int lane);
  return int'(ctl_records.status_beats[frame*LANES+lane][ST_DROPS_LSB+:CNT_W]);
endfunction

task automatic test_run_max();
  longint unsigned edge_index;
  longint unsigned last_run;
  longint unsigned held_first;
  longint unsigned open_edge;
  longint unsigned deadline;
  int frames;
  int expected;
  int dropped[$];
  logic [7:0] id = 8'(rng.below(256));
  logic [7:0] held_ids[6];

  ctl_start();
  configure(1, 0, BINS - 1, 0);
  write_reg(REG_FRAME_CFG, 32'h0001_0001);
  ctl_set_frame_shots(1);
  stim.tracker.listen_timeout = 1;
  rec_sink.ready_rate = 0.0;
  enable();

  // Frames 0 and 1, then frame 2 once frame 0 is in the output FIFO and bank 0 is free again
  edge_index = next_shot_edge;
  stim.add_shot(edge_index, id++, 0, null);
  run_event(edge_index, 0, 100);
  stim.add_shot(edge_index + 10, id++, 0, null);
  edge_index += RunBankWait;
  stim.add_shot(edge_index, id++, 0, null);
  run_event(edge_index, 4, 150);

  // The run, one frame per cycle, and the first strobes behind it in the cycles that follow
  run_frame_limit(RunFirst + RunMax);
  for (int frame = RunFirst; frame < RunFirst + RunMax; frame++) begin
    edge_index++;
    stim.add_shot(edge_index, id++, 0, null);
  end
  last_run = edge_index;
  run_event(last_run - RunMax + 3, 1, 200);
  run_event(last_run, 1, 200);
  for (int strobe = 1; strobe <= RunHeldAtOnce; strobe++) begin
    stim.add_shot(last_run + 64'(strobe), id++, 0, null);
  end
  run_event(last_run + 1, 5, 300);
  run_event(last_run + 2, 6, 300);
  run_event(last_run + 5, 6, 300);
  ctl_extend_watchdog(edge_index - edge_count + 100000);

  // STAT_CLEAR after the run, with ENABLE kept
  wait_edge(last_run + 20);
  if (ctl_records.records != 0) report_error("records left while the sink was stopped");
  write_reg(REG_CTRL, 32'h3);
  cleared_frames = stim.tracker.frames;
  if (cleared_frames != RunFirst + RunMax) begin
    report_error($sformatf("%0d frames planned before the clear", cleared_frames));
  end
  expect_reg(REG_FRAME_COUNT, 32'hfff, 32'h0, "FRAME_COUNT after STAT_CLEAR");

  // More held strobes: a repeat, a skip, an ID error, events on and between them
  held_first = edge_count + 16;
  held_ids = '{id, id, id + 8'd3, id + 8'd100, id + 8'd101, id + 8'd102};
  foreach (held_ids[strobe]) stim.add_shot(held_first + 64'(strobe), held_ids[strobe], 0, null);
  id = held_ids[5] + 8'd1;
  run_event(held_first, 5, 300);
  run_event(held_first + 2, 5, 300);
  run_event(held_first + 3, 6, 300);
  run_event(held_first + 20, 6, 300);
  wait_edge(held_first + 40);
  expect_reg(REG_FRAME_COUNT, 32'hfff, 32'h0, "FRAME_COUNT after the held strobes");
  expect_reg(REG_OVERRUN_COUNT, 32'hfff, 32'h0, "OVERRUN_COUNT after the held strobes");
  expect_reg(REG_DUP_COUNT, 32'hfff, 32'h0, "DUP_COUNT after the held strobes");
  expect_reg(REG_MISSING_COUNT, 32'hfff, 32'h0, "MISSING_COUNT after the held strobes");
  expect_reg(REG_ID_ERROR_COUNT, 32'hfff, 32'h0, "ID_ERROR_COUNT after the held strobes");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_SHOT_ID, 32'h0, "IRQ_STATUS.SHOT_ID");
  expect_reg(REG_STATUS, 32'h2, 32'h0, "STATUS.FRAME_OPEN after the held strobes");
  expect_reg(REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * 5 + 4 * DROP_WINDOW), 32'hfff, 32'h2,
             "DROP[5][window] after the held strobes");
  expect_reg(REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * 6 + 4 * DROP_WINDOW), 32'hfff, 32'h2,
             "DROP[6][window] after the held strobes");

  // Release; the next strobe comes once frame 1 has left, so bank 1 is FREE
  rec_sink.ready_rate = 1.0;
  deadline = edge_count + 64'(DrainAllowance);
  while (ctl_records.records < 2 * LANES) begin
    @(negedge clk);
    if (edge_count > deadline) $fatal(1, "frame 1 did not leave by edge %0d", edge_count);
  end
  wait_edge(edge_count + 64);
  run_frame_limit(-1);
  open_edge = edge_count + 16;
  run_event(open_edge - 5, 5, 300);
  stim.add_shot(open_edge, id, 0, null);
  run_event(open_edge, 7, 500);

  // Every record: 16 a frame at one beat per cycle
  wait_edge(open_edge + 4);
  frames = stim.tracker.frames;
  expected = frames * LANES;
  deadline = edge_count + 64'(expected * RECORD_BEATS + DrainAllowance);
  ctl_extend_watchdog(deadline - edge_count + 64'(DrainAllowance));
  while (ctl_records.records < expected) begin
    @(negedge clk);
    if (edge_count > deadline) begin
      $fatal(1, "watchdog: %0d of %0d records by edge %0d", ctl_records.records, expected,
             edge_count);
    end
  end

  // The run reached RUN_MAX, and the frame after the held strobes took a bank
  if (frames != RunFirst + RunMax + 1 || ctl_tracker.frames != frames) begin
    report_error($sformatf(
                 "%0d frames planned, %0d seen at the ports", frames, ctl_tracker.frames));
  end
  ctl_take_overruns(dropped);
  if (dropped.size() != RunMax || dropped[0] != RunFirst ||
      dropped[$] != RunFirst + RunMax - 1) begin
    report_error($sformatf(
                 "%0d frames dropped, from %0d to %0d", dropped.size(), dropped[0], dropped[$]));
  end
  if (run_drops(frames - 1, 5) != 4 || run_drops(frames - 1, 6) != 4) begin
    report_error($sformatf("frame after the held strobes has DROPS %0d and %0d in lanes 5 and 6",
                           run_drops(frames - 1, 5), run_drops(frames - 1, 6)));
  end

  // Counter expectations of the end of test start at the clear
  foreach (dropped[index]) begin
    if (dropped[index] >= cleared_frames) continue;
    cleared_overruns++;
    for (int lane = 0; lane < LANES; lane++) begin
      cleared_overrun_drops[lane] += ctl_pass[dropped[index]][lane];
    end
  end
  ctl_expect_drop_counters();
  $display("kl_tb: run of %0d frames from frame %0d, %0d strobes held back, frame %0d at edge %0d",
           dropped.size(), RunFirst, RunHeldAtOnce + $size(held_ids), frames - 1, open_edge);
endtask

// ENABLE cleared in mid-frame, shots go on, ENABLE set again
task automatic test_enable_clear();
  kl_scene scene;
  int clear_shot = ((seed & 2) == 0) ? 20 + rng.below(6) : 30 + rng.below(6);
  int idle_shots = 6 + rng.below(7);
  bit on_strobe = (seed & 1) == 1;
  longint unsigned frame1_open;
  longint unsigned clear_edge;
  longint unsigned reopen_edge;
  longint unsigned last_strobe;

  ctl_start();
  configure(4, 0, BINS - 1, 0);
  rec_sink.ready_rate = rng.range(0.5, 1.0);
  enable();
  scene = ctl_scene();

  // Frame 0, then frame 1 cut after clear_shot shots, before or after frame 0 has left
  for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_id, 0);
  frame1_open = next_shot_edge;
  for (int shot = 0; shot < clear_shot; shot++) plan_shot(scene, shot, next_id, 0);
  clear_edge = next_shot_edge - 64'(ShotPeriod);
  if (!on_strobe) clear_edge += 64'(1 + rng.below(ShotPeriod - 2));

  // Shots while disabled, then frames 2 and 3
  for (int shot = 0; shot < idle_shots; shot++) plan_shot(scene, shot, next_id, 0);
  reopen_edge = next_shot_edge;
  for (int shot = 0; shot < 2 * FrameShots; shot++) plan_shot(scene, shot % FrameShots, next_id, 0);
  last_strobe = next_shot_edge - 64'(ShotPeriod);

  wait_edge(frame1_open + 10 * ShotPeriod);
  expect_reg(REG_STATUS, 32'h2, 32'h2, "STATUS.FRAME_OPEN before the clear");

  // A few cycles of status latency are allowed, the next strobe is 700 cycles away
  ctl_write_at(clear_edge, REG_CTRL, 32'h0);
  wait_edge(clear_edge + 8);
  expect_reg(REG_STATUS, 32'h2, 32'h0, "STATUS.FRAME_OPEN after the clear");
  ctl_write_at(reopen_edge - 1, REG_CTRL, 32'h1);
  wait_edge(reopen_edge + 8);
  expect_reg(REG_STATUS, 32'h2, 32'h2, "STATUS.FRAME_OPEN after the strobe");

  // Cleared exactly as the timeout closes frame 3: not short
  ctl_write_at(last_strobe + 64'(ListenTimeout) - 1, REG_CTRL, 32'h0);
  ctl_settle();
  if (stim.tracker.frames != 4) report_error($sformatf("%0d frames", stim.tracker.frames));
  for (int frame = 0; frame < 4; frame++) begin
    ctl_expect_flag(frame, ST_SHORT_BIT, frame == 1, "SHORT");
    ctl_expect_flag(frame, ST_LONG_BIT, 0, "LONG");
  end
  ctl_expect_flag(0, ST_NO_PREV_BIT, 1, "NO_PREV");
  ctl_expect_flag(2, ST_NO_PREV_BIT, 1, "NO_PREV");
  ctl_expect_flag(3, ST_NO_PREV_BIT, 0, "NO_PREV");
  ctl_expect_drop_counters();
  $display("kl_tb: cleared after %0d shots of frame 1 %s, %0d shots while disabled", clear_shot,
           on_strobe ? "with a strobe" : "between strobes", idle_shots);
endtask

// Snapshot sink never ready for frames 1 to 3, ready for frame 4
task automatic test_snap_stall();
  kl_scene scene;
  int frames = 5;
  longint unsigned frame_open[5];
  longint unsigned deadline;
  longint unsigned reference;
  int pixel = rng.below(LANES);

  ctl_start();
  check_latency = 1;
  configure(4, 0, BINS - 1, 0);
  snap_sink.ready_rate = 0.0;
  snap_check.pixel = pixel;
  enable();
  scene = ctl_scene();
  for (int frame = 0; frame < frames; frame++) begin
    frame_open[frame] = next_shot_edge;
    for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_id, 0);
  end

  // Frame 0 without a snapshot gives the reference processing time
  ctl_write_at(frame_open[0] + 32 * ShotPeriod, REG_SNAP_CFG, 32'h100 | 32'(pixel));

  // Ready late: after frame 3 has left
  deadline = frame_open[4] + 64'(DrainAllowance);
  while (ctl_records.records < 4 * LANES) begin
    @(negedge clk);
    if (edge_count > deadline) $fatal(1, "frame 3 did not leave by edge %0d", edge_count);
  end
  if (snap_check.beats != 0) report_error("snapshot beats taken by a sink that is never ready");
  if (SNAPSHOT_EN != 0 && snap_bus.tvalid !== 1'b1) report_error("no snapshot is waiting");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_SNAPSHOT, 32'h0, "IRQ_STATUS.SNAPSHOT while stalled");
  snap_sink.ready_rate = rng.range(0.3, 1.0);

  ctl_settle();
  reference = ctl_records.frame_done_edge[0] - stim.tracker.frame_last_strobe[0];
  for (int frame = 1; frame < frames; frame++) begin
    longint unsigned latency = ctl_records.frame_done_edge[frame] -
        stim.tracker.frame_last_strobe[frame];
    if (latency > reference + 64'(RECORD_BEATS * LANES)) begin
      report_error($sformatf(
                   "frame %0d took %0d cycles, %0d without a snapshot", frame, latency, reference));
    end
  end
  wait_edge(edge_count + 64'(2 * SNAP_BEATS * 4));
  if (SNAPSHOT_EN != 0 && snap_check.snapshots != 2) begin
    report_error($sformatf("%0d snapshots, expected frames 1 and 4", snap_check.snapshots));
  end
  $display("kl_tb: snapshot pixel %0d, reference processing %0d cycles", pixel, reference);
endtask

// Adds an event at exactly this edge unless the lane already has one there
function automatic void ctl_insert_event(int lane, longint unsigned edge_index, int stamp);
  kl_tdc_event_t item;
  int position = stim.tdc.lanes[lane].size();
  item.edge_index = edge_index;
  item.stamp = TS_W'(stamp);
  item.parity = ^item.stamp;
  foreach (stim.tdc.lanes[lane][index]) begin
    if (stim.tdc.lanes[lane][index].edge_index == edge_index) return;
    if (stim.tdc.lanes[lane][index].edge_index > edge_index) begin
      position = index;
      break;
    end
  end
  stim.tdc.lanes[lane].insert(position, item);
  if (stim.tdc.next_free[lane] <= edge_index) stim.tdc.next_free[lane] = edge_index + 1;
endfunction

// Reset in mid-traffic, then the first cycle out of reset and normal traffic again
task automatic test_reset_mid();
  kl_scene scene;
  kl_frame_tracker tracker;
  int hold = 3 + rng.below(4);
  int records_before = 2 + rng.below(10);
  int pixel = rng.below(LANES);
  longint unsigned deadline;
  longint unsigned first;
  longint unsigned last;
  int lanes_hit = 0;

  ctl_start();
  configure(4, 0, BINS - 1, 0);
  write_reg(REG_SNAP_CFG, 32'h100 | 32'(pixel));
  rec_sink.ready_rate  = rng.range(0.4, 0.9);
  rec_sink.stall_rate  = 0.002;
  snap_sink.ready_rate = 0.02;
  enable();
  scene = ctl_scene();
  for (int shot = 0; shot < 2 * FrameShots; shot++) plan_shot(scene, shot % FrameShots, next_id, 0);

  // Records, a snapshot, events and strobes in flight
  deadline = edge_count + 64'(3 * FrameShots * ShotPeriod);
  while (ctl_records.records < records_before) begin
    @(negedge clk);
    if (edge_count > deadline) $fatal(1, "no records by edge %0d", edge_count);
  end
  if (snap_check.beats == 0 || snap_check.beats % SNAP_BEATS == 0) begin
    $display("kl_tb: note: no snapshot in flight at the reset");
  end
  if (!u_dut.u_hist_mon.drains_complete()) report_error("records left before the drain ended");

  // Reset from the next edge on; the laser stops, lane events go on
  first = edge_count;
  last  = first + 64'(hold - 1);
  rst_n = 1'b0;
  $fwrite(scene_fd, "reset %0d %0d\n", first, last);
  drains_before = u_dut.u_hist_mon.drained_banks();
  stim.shots.delete();
  tracker = new();
  tracker.shots_per_frame = FrameShots;
  tracker.listen_timeout = ListenTimeout;
  stim.tracker = tracker;
  apb.tracker = tracker;
  ctl_records = new();
  rec_check = ctl_records;
  rec_sink.consumer = ctl_records;
  snap_check = new();
  snap_check.pixel = -1;
  snap_sink.consumer = snap_check;

  // First edge out of reset: a strobe and events, and strobes before INIT_DONE
  stim.add_shot(last + 1, next_id, 0, null);
  stim.add_shot(last + 60, next_id + 8'd1, 1, scene);
  stim.add_shot(last + 300, next_id + 8'd2, 2, scene);
  next_id += 8'd3;
  for (int lane = 0; lane < LANES; lane++) begin
    if (rng.chance(0.75)) begin
      ctl_insert_event(lane, last + 1, (100 + rng.below(1800)) * TICKS_PER_NS);
      lanes_hit++;
    end
  end
  ctl_extend_watchdog(64'(4 * FrameShots * ShotPeriod + 3 * DrainAllowance));

  // ENABLE written in an access phase that waits through reset
  wait_edge(last - 1);
  apb_bus.psel = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite = 1'b1;
  apb_bus.paddr = REG_CTRL;
  apb_bus.pwdata = 32'h1;
  apb_bus.pstrb = 4'hf;
  @(negedge clk);
  apb_bus.penable = 1'b1;
  @(posedge clk);
  if (apb_bus.pready !== 1'b0) report_error("pready high in reset");
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  if (edge_count != last + 1) $fatal(1, "reset release at edge %0d, not %0d", edge_count, last + 1);
  // An access phase that waited through reset completes at the second edge out of reset
  if (apb_bus.pready !== 1'b0) report_error("pready high at the first edge out of reset");
  @(posedge clk);
  if (apb_bus.pready !== 1'b1) report_error("pready low at the second edge out of reset");
  if (apb_bus.pslverr !== 1'b0) report_error("pslverr on the write of CTRL after reset");
  $fwrite(scene_fd, "apb %0d %03h %08h\n", edge_count, REG_CTRL, 32'h1);
  @(negedge clk);
  apb.idle();

  // Registers are back at reset, INIT_DONE rises 512 cycles after reset
  expect_reg(REG_CTRL, 32'hffff_ffff, 32'h1, "CTRL after reset");
  expect_reg(REG_STATUS, 32'hffff_ffff, 32'h0, "STATUS after reset");
  expect_reg(REG_FRAME_COUNT, 32'hffff_ffff, 32'h0, "FRAME_COUNT after reset");
  expect_reg(REG_SNAP_CFG, 32'hffff_ffff, 32'h0, "SNAP_CFG after reset");
  expect_reg(REG_WINDOW, 32'hffff_ffff, CtlWindowReset, "WINDOW after reset");
  wait_edge(last + 1 + 64'(CtlInitCycles) - 16);
  expect_reg(REG_STATUS, 32'h1, 32'h0, "STATUS.INIT_DONE before 512 cycles");
  wait_edge(last + 1 + 64'(CtlInitCycles) + 16);
  expect_reg(REG_STATUS, 32'h1, 32'h1, "STATUS.INIT_DONE after 512 cycles");
  expect_reg(REG_FRAME_COUNT, 32'hfff, 32'h0, "FRAME_COUNT before traffic");
  tracker.set_enable(edge_count, 1'b1);

  // Traffic again
  configure(4, 0, BINS - 1, 0);
  write_reg(REG_SNAP_CFG, 32'h100 | 32'(pixel));
  snap_check.pixel = pixel;
  snap_sink.ready_rate = rng.range(0.5, 1.0);
  enable();
  for (int shot = 0; shot < 2 * FrameShots; shot++) plan_shot(scene, shot % FrameShots, next_id, 0);
  ctl_settle();
  ctl_expect_drop_counters();
  wait_edge(edge_count + 64'(2 * SNAP_BEATS * 2));
  if (SNAPSHOT_EN != 0 && snap_check.snapshots != 2) begin
    report_error($sformatf("%0d snapshots after reset, expected 2", snap_check.snapshots));
  end
  $display("kl_tb: reset at edges %0d to %0d after %0d records, %0d lanes hit at edge %0d", first,
           last, records_before, lanes_hit, last + 1);
endtask

// Register map: expected contents, checked in full after every group of accesses
logic [31:0] ctl_map[logic [11:0]];

function automatic logic [31:0] ctl_build_value();
  logic [31:0] value = '0;
  value[0] = PILEUP_EN != 0;
  value[1] = WEATHER_EN != 0;
  value[2] = SNAPSHOT_EN != 0;
  value[12:8] = 5'(LANES);
  value[27:16] = 12'(BINS);
  return value;
endfunction

task automatic ctl_check_map(string when);
  foreach (ctl_map[address]) begin
    expect_reg(address, 32'hffff_ffff, ctl_map[address], $sformatf("%03h %s", address, when));
  end
endtask

task automatic ctl_write_expect(logic [11:0] address, logic [31:0] data, bit error);
  longint unsigned done_edge;
  apb.write(address, data, done_edge, error);
endtask

// Parity errors on one lane at consecutive edges from the given one
function automatic void ctl_parity_burst(int lane, longint unsigned first_edge, int count);
  for (int index = 0; index < count; index++) begin
    stim.tdc.push(lane, first_edge + 64'(index), (200 + index % 1500) * TICKS_PER_NS, 1'b1);
  end
endfunction

// A W1C write and the set of the same bit in one cycle, aligned through irq_o
task automatic ctl_w1c_same_cycle();
  longint unsigned event_edge;
  longint unsigned write_edge;
  int set_delay;
  int clear_delay;
  logic [31:0] status;
  logic [31:0] parity_bit = 32'h1 << IRQ_PARITY;

  write_reg(REG_IRQ_ENABLE, parity_bit);
  write_reg(REG_IRQ_STATUS, 32'h7f);
  expect_reg(REG_IRQ_STATUS, 32'hffff_ffff, 32'h0, "IRQ_STATUS after clearing all");

  // Event to irq_o, and W1C write to irq_o
  event_edge = edge_count + 8;
  ctl_irq_rises.delete();
  ctl_irq_falls.delete();
  stim.tdc.push(0, event_edge, 1000 * TICKS_PER_NS, 1'b1);
  wait_edge(event_edge + 40);
  if (ctl_irq_rises.size() != 1) begin
    report_error($sformatf("irq_o rose %0d times after one parity error", ctl_irq_rises.size()));
    return;
  end
  set_delay  = int'(ctl_irq_rises[0] - event_edge);
  write_edge = edge_count + 8;
  ctl_write_at(write_edge, REG_IRQ_STATUS, parity_bit);
  wait_edge(write_edge + 20);
  if (ctl_irq_falls.size() != 1) begin
    report_error($sformatf("irq_o fell %0d times after a W1C write", ctl_irq_falls.size()));
    return;
  end
  clear_delay = int'(ctl_irq_falls[0] - write_edge);

  // Set one cycle before the clear, in the same cycle, one cycle after
  for (int offset = -1; offset <= 1; offset++) begin
    write_edge = edge_count + 40;
    event_edge = write_edge + 64'(clear_delay - set_delay + offset);
    stim.tdc.push(0, event_edge, 1000 * TICKS_PER_NS, 1'b1);
    ctl_write_at(write_edge, REG_IRQ_STATUS, parity_bit);
    wait_edge(write_edge + 30);
    read_reg(REG_IRQ_STATUS, status);
    if (status[IRQ_PARITY] !== (offset >= 0)) begin
      report_error($sformatf(
                   "parity set %0d cycle(s) from its W1C clear leaves IRQ_STATUS.PARITY %b",
                   offset,
                   status[IRQ_PARITY]
                   ));
    end
    if (irq !== status[IRQ_PARITY]) report_error("irq_o does not follow IRQ_STATUS.PARITY");
    write_reg(REG_IRQ_STATUS, parity_bit);
  end
  $display("kl_tb: parity error to irq_o %0d cycles, W1C write to irq_o %0d cycles", set_delay,
           clear_delay);
endtask

// Saturation at 4,095 on one lane's parity counter, then STAT_CLEAR
task automatic ctl_saturation();
  int lane = rng.below(LANES);
  logic [11:0] counter = REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * lane + 4 * DROP_PARITY);
  logic [31:0] saturation_bit = 32'h1 << IRQ_SATURATION;
  longint unsigned first_edge;
  int values[$];

  write_reg(REG_CTRL, 32'h2);
  stim.tdc.parity_errors = '{default: 0};
  write_reg(REG_IRQ_STATUS, 32'h7f);
  write_reg(REG_IRQ_ENABLE, saturation_bit);

  first_edge = edge_count + 8;
  ctl_parity_burst(lane, first_edge, int'(STAT_MAX) - 1);
  wait_edge(first_edge + 64'(STAT_MAX) + 30);
  expect_reg(counter, 32'hffff_ffff, 32'(STAT_MAX) - 1, "parity counter at 4,094");
  expect_reg(counter + 12'(4 * (DROP_WINDOW - DROP_PARITY)), 32'hffff_ffff, 32'h0,
             "window counter of the parity lane");
  expect_reg(REG_IRQ_STATUS, saturation_bit, 32'h0, "IRQ_STATUS.SATURATION at 4,094");
  if (irq !== 1'b0) report_error("irq_o high before saturation");

  first_edge = edge_count + 8;
  ctl_parity_burst(lane, first_edge, 1);
  wait_edge(first_edge + 30);
  expect_reg(counter, 32'hffff_ffff, 32'(STAT_MAX), "parity counter at 4,095");
  expect_reg(REG_IRQ_STATUS, saturation_bit, saturation_bit, "IRQ_STATUS.SATURATION at 4,095");
  if (irq !== 1'b1) report_error("irq_o low with SATURATION set and enabled");

  first_edge = edge_count + 8;
  ctl_parity_burst(lane, first_edge, 20);
  wait_edge(first_edge + 50);
  expect_reg(counter, 32'hffff_ffff, 32'(STAT_MAX), "parity counter past 4,095");

  // STAT_CLEAR clears the counters, not the interrupt
  write_reg(REG_CTRL, 32'h2);
  expect_reg(counter, 32'hffff_ffff, 32'h0, "parity counter after STAT_CLEAR");
  expect_reg(REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL after STAT_CLEAR");
  expect_reg(REG_IRQ_STATUS, saturation_bit, saturation_bit, "SATURATION after STAT_CLEAR");
  write_reg(REG_IRQ_STATUS, saturation_bit);
  expect_reg(REG_IRQ_STATUS, saturation_bit, 32'h0, "IRQ_STATUS.SATURATION after its W1C");
  if (irq !== 1'b0) report_error("irq_o high after the W1C");

  // STAT_CLEAR among increments: a counter of 2 or more either clears or counts on from 0
  for (int offset = -8; offset <= 8; offset++) begin
    longint unsigned clear_edge = edge_count + 80;
    logic [31:0] value;
    ctl_parity_burst(lane, clear_edge - 60, 3);
    ctl_parity_burst(lane, clear_edge + 64'(offset), 1);
    ctl_write_at(clear_edge, REG_CTRL, 32'h2);
    wait_edge(clear_edge + 40);
    read_reg(counter, value);
    values.push_back(int'(value));
    if (value > 1) begin
      report_error($sformatf(
                   "parity counter %0d after STAT_CLEAR with an error at offset %0d", value, offset
                   ));
    end
    if (values.size() > 1 && values[$] < values[$-1]) begin
      report_error($sformatf("STAT_CLEAR outcome not monotonic in the error offset: %p", values));
    end
  end
  if (values[0] != 0 || values[$] != 1) begin
    report_error($sformatf("STAT_CLEAR outcomes %p do not span the clear", values));
  end
  $display("kl_tb: STAT_CLEAR outcomes for error offsets -8 to 8: %p", values);
  write_reg(REG_CTRL, 32'h2);
  stim.tdc.parity_errors = '{default: 0};
  expect_reg(counter, 32'hffff_ffff, 32'h0, "parity counter after the last STAT_CLEAR");
  write_reg(REG_IRQ_STATUS, 32'h7f);
endtask

// Read-write register and the bits that hold what is written
typedef struct {
  logic [11:0] address;
  logic [31:0] pattern;
  logic [31:0] mask;
} ctl_rw_t;

task automatic test_regs();
  ctl_rw_t rw_list[$];
  logic [11:0] unmapped[$] = '{
      12'h034,
      12'h038,
      12'h03c,
      12'h078,
      12'h0a0,
      12'h0fc,
      12'h114,
      12'h118,
      12'h11c,
      12'h1f4,
      12'h2f8,
      12'h2fc,
      12'h300,
      12'h304,
      12'h800,
      12'hffc
  };
  logic [11:0] read_only[$] = '{
      REG_STATUS,
      REG_BUILD,
      REG_FRAME_COUNT,
      REG_OVERRUN_COUNT,
      REG_MISSING_COUNT,
      REG_DUP_COUNT,
      REG_ID_ERROR_COUNT,
      REG_FOG_COUNT,
      REG_RAIN_COUNT,
      REG_LAST_FRAME,
      12'h100,
      12'h10c,
      12'h1e8,
      12'h2f0
  };
  logic [31:0] data;
  logic [31:0] irq_status;
  bit slverr;
  kl_scene scene;
  int pixel = rng.below(LANES);
  int hot_limit = 200 + rng.below(120);
  bit hot_seen = 0;
  bit parity_seen = 0;

  ctl_start();

  // Reset values
  ctl_map[REG_CTRL] = 32'h0;
  ctl_map[REG_STATUS] = 32'h1;
  ctl_map[REG_BUILD] = ctl_build_value();
  ctl_map[REG_IRQ_STATUS] = 32'h0;
  ctl_map[REG_IRQ_ENABLE] = 32'h0;
  ctl_map[REG_FRAME_COUNT] = 32'h0;
  ctl_map[REG_OVERRUN_COUNT] = 32'h0;
  ctl_map[REG_MISSING_COUNT] = 32'h0;
  ctl_map[REG_DUP_COUNT] = 32'h0;
  ctl_map[REG_ID_ERROR_COUNT] = 32'h0;
  ctl_map[REG_FOG_COUNT] = 32'h0;
  ctl_map[REG_RAIN_COUNT] = 32'h0;
  ctl_map[REG_LAST_FRAME] = 32'h0;
  ctl_map[REG_FRAME_CFG] = 32'h02bc_0040;
  ctl_map[REG_WINDOW] = 32'h07ff_0000;
  ctl_map[REG_HOT_CFG] = 32'h0;
  ctl_map[REG_SHOT_CFG] = 32'h0001_0004;
  ctl_map[REG_PILEUP_CFG] = 32'h0000_0008;
  ctl_map[REG_TAPS] = 32'h0103_0301;
  ctl_map[REG_FILTER] = 32'hc030_4003;
  ctl_map[REG_MIN_HEIGHT] = 32'h0000_0030;
  ctl_map[REG_NOISE_MIN] = 32'h0000_0010;
  ctl_map[REG_CLASS_CFG] = 32'ha050_0c06;
  ctl_map[REG_WEATHER_CFG] = 32'h0004_014d;
  ctl_map[REG_RANGE_CFG] = 32'hfff8_95e5;
  ctl_map[REG_SNAP_CFG] = 32'h0;
  ctl_map[REG_DETECT_CFG] = 32'h0000_0008;
  for (int lane = 0; lane < LANES; lane++) begin
    for (int reason = 0; reason < DROP_REASONS; reason++) begin
      ctl_map[REG_DROP_BASE+12'(REG_DROP_LANE_STRIDE*lane+4*reason)] = 32'h0;
    end
  end
  ctl_check_map("at reset");

  // Unmapped addresses, read and write
  foreach (unmapped[index]) begin
    apb.read(unmapped[index], data, 1'b1);
    ctl_write_expect(unmapped[index], 32'hffff_ffff, 1'b1);
  end

  // Read-only registers
  foreach (read_only[index]) ctl_write_expect(read_only[index], 32'hffff_ffff, 1'b1);
  ctl_check_map("unmapped and read-only writes");

  // Read-write registers, reserved bits read 0
  rw_list = '{
      '{REG_FRAME_CFG, 32'h1234_ff2c, 32'hffff_01ff},
      '{REG_WINDOW, 32'hf9a5_fc3c, 32'h07ff_07ff},
      '{REG_HOT_CFG, 32'hdead_beef, 32'h0000_ffff},
      '{REG_SHOT_CFG, 32'hffe9_ff5a, 32'h001f_00ff},
      '{REG_PILEUP_CFG, 32'h5555_aaaa, 32'h0000_ffff},
      '{REG_TAPS, 32'h8040_2010, 32'hffff_ffff},
      '{REG_FILTER, 32'h1122_33f4, 32'hffff_ff0f},
      '{REG_MIN_HEIGHT, 32'hfff1_2345, 32'h000f_ffff},
      '{REG_NOISE_MIN, 32'h1234_5678, 32'h000f_ffff},
      '{REG_CLASS_CFG, 32'h77c8_f1e2, 32'hffff_3f3f},
      '{REG_WEATHER_CFG, 32'hfff0_fabc, 32'h001f_07ff},
      '{REG_RANGE_CFG, 32'h8001_7fff, 32'hffff_ffff},
      '{REG_SNAP_CFG, 32'hffff_fef5, (SNAPSHOT_EN != 0) ? 32'h0000_010f : 32'h0},
      '{REG_DETECT_CFG, 32'hffff_ffd5, 32'h0000_003f},
      '{REG_IRQ_ENABLE, 32'hffff_ffff, 32'h0000_007f}
  };
  foreach (rw_list[index]) begin
    write_reg(rw_list[index].address, rw_list[index].pattern);
    ctl_map[rw_list[index].address] = rw_list[index].pattern & rw_list[index].mask;
  end
  ctl_check_map("pattern writes");

  // Address bits [1:0] are ignored
  write_reg(REG_WINDOW | 12'h2, 32'h0123_0045);
  ctl_map[REG_WINDOW] = 32'h0123_0045;
  expect_reg(REG_WINDOW | 12'h3, 32'hffff_ffff, 32'h0123_0045, "WINDOW at byte offset 3");

  // CTRL: ENABLE reads back, STAT_CLEAR reads 0, reserved bits 0
  write_reg(REG_CTRL, 32'hffff_fffc);
  expect_reg(REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL after reserved bits");
  write_reg(REG_CTRL, 32'h3);
  expect_reg(REG_CTRL, 32'hffff_ffff, 32'h1, "CTRL with ENABLE and STAT_CLEAR");
  write_reg(REG_CTRL, 32'h0);

  // Illegal values change nothing, the limits are legal
  ctl_write_expect(REG_FRAME_CFG, 32'h02bc_0000, 1'b1);
  ctl_write_expect(REG_FRAME_CFG, 32'h02bc_0191, 1'b1);
  ctl_write_expect(REG_FRAME_CFG, 32'h02bc_01ff, 1'b1);
  ctl_write_expect(REG_SHOT_CFG, 32'h0000_0004, 1'b1);
  ctl_write_expect(REG_SHOT_CFG, 32'h0011_0004, 1'b1);
  ctl_write_expect(REG_SHOT_CFG, 32'h001f_0004, 1'b1);
  ctl_write_expect(REG_WEATHER_CFG, 32'h0000_014d, 1'b1);
  ctl_write_expect(REG_WEATHER_CFG, 32'h0011_014d, 1'b1);
  ctl_write_expect(REG_WEATHER_CFG, 32'h001f_014d, 1'b1);
  ctl_write_expect(REG_DETECT_CFG, 32'h0000_0000, 1'b1);
  ctl_write_expect(REG_DETECT_CFG, 32'h0000_0021, 1'b1);
  ctl_write_expect(REG_DETECT_CFG, 32'h0000_003f, 1'b1);
  ctl_check_map("illegal values");
  ctl_write_expect(REG_FRAME_CFG, 32'h0001_0001, 1'b0);
  expect_reg(REG_FRAME_CFG, 32'hffff_ffff, 32'h0001_0001, "FRAME_CFG with 1 shot");
  ctl_write_expect(REG_FRAME_CFG, 32'h0001_0190, 1'b0);
  expect_reg(REG_FRAME_CFG, 32'hffff_ffff, 32'h0001_0190, "FRAME_CFG with 400 shots");
  ctl_map[REG_FRAME_CFG] = 32'h0001_0190;
  ctl_write_expect(REG_SHOT_CFG, 32'h0001_0004, 1'b0);
  expect_reg(REG_SHOT_CFG, 32'hffff_ffff, 32'h0001_0004, "SHOT_CFG with 1 SPAD");
  ctl_write_expect(REG_SHOT_CFG, 32'h0010_0004, 1'b0);
  ctl_map[REG_SHOT_CFG] = 32'h0010_0004;
  ctl_write_expect(REG_WEATHER_CFG, 32'h0001_014d, 1'b0);
  expect_reg(REG_WEATHER_CFG, 32'hffff_ffff, 32'h0001_014d, "WEATHER_CFG with FOG_K 1");
  ctl_write_expect(REG_WEATHER_CFG, 32'h0010_014d, 1'b0);
  ctl_map[REG_WEATHER_CFG] = 32'h0010_014d;
  ctl_write_expect(REG_DETECT_CFG, 32'h0000_0001, 1'b0);
  expect_reg(REG_DETECT_CFG, 32'hffff_ffff, 32'h0000_0001, "DETECT_CFG with BASE_HALF 1");
  ctl_write_expect(REG_DETECT_CFG, 32'h0000_0020, 1'b0);
  ctl_map[REG_DETECT_CFG] = 32'h0000_0020;
  ctl_check_map("limit values");

  // Partial strobes: error and no change
  foreach (rw_list[index]) begin
    logic [3:0] strobes = 4'(1 + rng.below(14));
    ctl_apb_raw(1'b1, rw_list[index].address, ~rw_list[index].pattern, strobes, data, slverr);
    if (slverr !== 1'b1) begin
      report_error($sformatf(
                   "write to %03h with pstrb %h gave no error", rw_list[index].address, strobes));
    end
  end
  ctl_apb_raw(1'b1, REG_CTRL, 32'h1, 4'h0, data, slverr);
  if (slverr !== 1'b1) report_error("write to CTRL with pstrb 0 gave no error");
  ctl_apb_raw(1'b1, REG_IRQ_ENABLE, 32'h7f, 4'h7, data, slverr);
  if (slverr !== 1'b1) report_error("write to IRQ_ENABLE with pstrb 7 gave no error");
  ctl_check_map("partial strobes");

  // W1C against a set in the same cycle, counter saturation and STAT_CLEAR
  ctl_w1c_same_cycle();
  ctl_saturation();
  ctl_map[REG_IRQ_ENABLE] = 32'h0;
  write_reg(REG_IRQ_ENABLE, 32'h0);
  ctl_check_map("statistics clear");

  // One frame that sets every other source: hot lanes, a repeated ID, parity, snapshot
  write_reg(REG_FRAME_CFG, 32'h02bc_0040);
  write_reg(REG_WINDOW, 32'h07ff_0000);
  write_reg(REG_SHOT_CFG, 32'h0001_0004);
  write_reg(REG_PILEUP_CFG, 32'h0000_0008);
  write_reg(REG_TAPS, 32'h0103_0301);
  write_reg(REG_FILTER, 32'hc030_4003);
  write_reg(REG_MIN_HEIGHT, 32'h0000_0030);
  write_reg(REG_NOISE_MIN, 32'h0000_0010);
  write_reg(REG_CLASS_CFG, 32'ha050_0c06);
  write_reg(REG_WEATHER_CFG, 32'h0004_014d);
  write_reg(REG_RANGE_CFG, 32'hfff8_95e5);
  write_reg(REG_DETECT_CFG, 32'h0000_0008);
  configure(4, 0, BINS - 1, hot_limit);
  write_reg(REG_IRQ_ENABLE, 32'h0);
  if (SNAPSHOT_EN != 0) begin
    write_reg(REG_SNAP_CFG, 32'h100 | 32'(pixel));
    snap_check.pixel = pixel;
  end
  stim.tdc.parity_error_rate = 1.0e-3;
  enable();
  scene = ctl_scene();
  for (int shot = 0; shot < FrameShots; shot++) begin
    plan_shot(scene, shot, (shot == 40) ? next_id - 8'd1 : next_id, 0);
  end
  ctl_settle();
  wait_edge(edge_count + 64'(4 * SNAP_BEATS));
  if (irq !== 1'b0) report_error("irq_o high with IRQ_ENABLE 0");

  // Every enable bit on its own
  for (int lane = 0; lane < LANES; lane++) begin
    if (ctl_records.count_bit(0, ST_HOT_BIT) != 0) hot_seen = 1;
    if (stim.tdc.parity_errors[lane] != 0) parity_seen = 1;
  end
  read_reg(REG_IRQ_STATUS, irq_status);
  if (irq_status[IRQS-1:0] !== {1'(SNAPSHOT_EN != 0), 1'b0, 1'b1, hot_seen, parity_seen, 1'b0, 1'b1})
  begin
    report_error($sformatf("IRQ_STATUS reads %02h after the frame", irq_status));
  end
  for (int source = 0; source < IRQS; source++) begin
    write_reg(REG_IRQ_ENABLE, 32'h1 << source);
    @(negedge clk);
    if (irq !== irq_status[source]) begin
      report_error($sformatf("irq_o %b with only source %0d enabled", irq, source));
    end
  end
  write_reg(REG_IRQ_ENABLE, 32'h7f);

  // W1C of one bit leaves the others; writing 0 clears nothing
  write_reg(REG_IRQ_STATUS, 32'hffff_ff80);
  expect_reg(REG_IRQ_STATUS, 32'hffff_ffff, irq_status, "IRQ_STATUS after writing 0 bits");
  write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_HOT);
  irq_status[IRQ_HOT] = 1'b0;
  expect_reg(REG_IRQ_STATUS, 32'hffff_ffff, irq_status, "IRQ_STATUS after clearing HOT");
  expect_reg(REG_HOT_CFG, 32'hffff_ffff, 32'(hot_limit), "HOT_CFG");
  if (!hot_seen) report_error("no lane turned hot");
  ctl_expect_drop_counters();
endtask

`KL_TEST(overrun_apb)
`KL_TEST(overrun_release)
`KL_TEST(one_shot)
`KL_TEST(token_five)
`KL_TEST(run_max)
`KL_TEST(enable_clear)
`KL_TEST(snap_stall)
`KL_TEST(reset_mid)
`KL_TEST(regs)
