// Constrained-random stress tests, checked against the reference model

// Profile of one stress test
typedef struct {
  int  shots;
  int  shots_min;
  int  shots_max;
  int  action_gap;
  real stall_chance;
  int  stall_max;
  real reset_chance;
  real write_chance;
  real read_chance;
} stress_profile_t;

kl_frame_tracker stress_tracker;
int stress_shadow_shots = 64;
int stress_shadow_timeout = 700;
int stress_shadow_skip = 4;
int stress_frames_seen = 0;
kl_rng stress_rng;
bit stress_monitor_on = 0;
bit stress_enable = 0;
int stress_planned = 0;
int stress_scene_left = 0;
kl_scene stress_scene;
longint unsigned stress_reenable_edge = 0;
longint unsigned stress_release_edge = 0;
int stress_resets = 0;
int stress_collisions = 0;
int stress_parity_set_delay = -1;
int stress_clear_delay = -1;
logic [31:0] stress_irq_enable = 32'h7f;

// Frame parameters for the tracker: a frame takes the shadow values written before its
// opening strobe, and a write at the opening edge is left for the next frame
always @(posedge clk) begin
  if (stress_monitor_on && stress_tracker.frames != stress_frames_seen) begin
    stress_frames_seen = stress_tracker.frames;
    stress_tracker.shots_per_frame = stress_shadow_shots;
    stress_tracker.listen_timeout = stress_shadow_timeout;
    stress_tracker.skip_max = stress_shadow_skip;
  end
  if (stress_monitor_on && rst_n === 1'b1 && apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 &&
      apb_bus.pwrite === 1'b1 && apb_bus.pready === 1'b1 && apb_bus.pslverr === 1'b0 &&
      apb_bus.pstrb == 4'hf) begin
    case ({apb_bus.paddr[11:2], 2'b00})
      REG_FRAME_CFG: begin
        stress_shadow_shots = int'(apb_bus.pwdata[SPF_W-1:0]);
        stress_shadow_timeout = (apb_bus.pwdata[31:16] == 0) ? 1 : int'(apb_bus.pwdata[31:16]);
      end
      REG_SHOT_CFG: stress_shadow_skip = int'(apb_bus.pwdata[7:0]);
      default: ;
    endcase
  end
end

function automatic void stress_new_tracker();
  stress_tracker = new();
  stress_tracker.shots_per_frame = 64;
  stress_tracker.listen_timeout = 700;
  stress_tracker.skip_max = 4;
  stress_shadow_shots = 64;
  stress_shadow_timeout = 700;
  stress_shadow_skip = 4;
  stress_frames_seen = 0;
  stim.tracker = stress_tracker;
  apb.tracker = stress_tracker;
endfunction

// Register accesses, every one logged for the checker
function automatic bit stress_write_refused(logic [11:0] address, logic [31:0] data);
  case (address)
    REG_FRAME_CFG: return data[SPF_W-1:0] == 0 || data[SPF_W-1:0] > SPF_MAX;
    REG_SHOT_CFG, REG_WEATHER_CFG: return data[20:16] == 0 || data[20:16] > 16;
    REG_DETECT_CFG: return data[5:0] == 0 || data[5:0] > 32;
    REG_STATUS, REG_BUILD, REG_FRAME_COUNT, REG_OVERRUN_COUNT, REG_MISSING_COUNT, REG_DUP_COUNT,
    REG_ID_ERROR_COUNT, REG_FOG_COUNT, REG_RAIN_COUNT, REG_LAST_FRAME:
    return 1;
    default: return address >= REG_DROP_BASE || address > REG_DETECT_CFG;
  endcase
endfunction

function automatic bit stress_mapped(logic [11:0] address);
  if (address >= REG_DROP_BASE) begin
    int offset = int'(address - REG_DROP_BASE);
    return offset < LANES * REG_DROP_LANE_STRIDE && offset % REG_DROP_LANE_STRIDE < 4 * DROP_REASONS;
  end
  return address <= REG_LAST_FRAME || (address >= REG_FRAME_CFG && address <= REG_DETECT_CFG);
endfunction

task automatic stress_write(logic [11:0] address, logic [31:0] data,
                            output longint unsigned done_edge);
  logic [31:0] unused;
  bit slverr;
  bit refused = stress_write_refused(address, data);
  apb.transfer(1'b1, address, data, unused, slverr, done_edge);
  if (slverr !== refused) begin
    report_error($sformatf(
                 "APB write %03h = %08h at edge %0d: pslverr %0b, expected %0b",
                 address,
                 data,
                 done_edge,
                 slverr,
                 refused
                 ));
  end
endtask

task automatic stress_read(logic [11:0] address, output logic [31:0] data);
  longint unsigned done_edge;
  bit slverr;
  apb.transfer(1'b0, address, '0, data, slverr, done_edge);
  $fwrite(scene_fd, "read %0d %03h %08h %0d\n", done_edge, address, data, slverr);
  if (slverr !== !stress_mapped(address)) begin
    report_error($sformatf("APB read %03h at edge %0d: pslverr %0b", address, done_edge, slverr));
  end
endtask

// Random parameter values, mostly legal and mostly in a range that still finds echoes
function automatic logic [31:0] stress_param_value(logic [11:0] address, stress_profile_t profile);
  logic [31:0] value = stress_rng.next();
  bit illegal = stress_rng.chance(0.06);
  case (address)
    REG_FRAME_CFG: begin
      int timeout;
      case (stress_rng.below(6))
        0: timeout = stress_rng.below(2);
        1: timeout = 20 + stress_rng.below(600);
        2: timeout = 700 + stress_rng.below(3000);
        default: timeout = ListenTimeout;
      endcase
      value[31:16] = 16'(timeout);
      value[15:0] = 16'(profile.shots_min + stress_rng.below(profile.shots_max - profile.shots_min + 1));
      if (illegal) value[8:0] = stress_rng.chance(0.5) ? 9'd0 : 9'(401 + stress_rng.below(111));
    end
    REG_WINDOW: begin
      value = '0;
      value[10:0] = 11'(stress_rng.chance(0.5) ? 0 : stress_rng.below(120));
      value[26:16] = 11'(stress_rng.chance(0.4) ? BINS - 1 : 1400 + stress_rng.below(648));
    end
    REG_HOT_CFG: value = stress_rng.chance(0.6) ? 32'h0 : 32'(60 + stress_rng.below(3000));
    REG_SHOT_CFG: begin
      value = '0;
      value[7:0] = 8'(stress_rng.below(9));
      value[20:16] = 5'(1 + stress_rng.below(16));
      if (illegal) value[20:16] = stress_rng.chance(0.5) ? 5'd0 : 5'(17 + stress_rng.below(15));
    end
    REG_PILEUP_CFG: value = 32'(stress_rng.below(80));
    REG_TAPS: begin
      if (stress_rng.chance(0.5)) value = 32'h0103_0301;
      else for (int tap = 0; tap < 4; tap++) value[8*tap+:8] = 8'(stress_rng.below(9));
    end
    REG_FILTER: begin
      value[3:0] = 4'(1 + stress_rng.below(5));
      value[7:4] = '0;
      value[15:8] = 8'(16 + stress_rng.below(128));
      value[23:16] = 8'(8 + stress_rng.below(96));
      value[31:24] = 8'(48 + stress_rng.below(208));
    end
    REG_MIN_HEIGHT: value = 32'(16 + stress_rng.below(400));
    REG_NOISE_MIN: value = 32'(4 + stress_rng.below(80));
    REG_CLASS_CFG: begin
      value = '0;
      value[5:0] = 6'(2 + stress_rng.below(10));
      value[13:8] = 6'(6 + stress_rng.below(20));
      value[23:16] = 8'(32 + stress_rng.below(96));
      value[31:24] = 8'(112 + stress_rng.below(144));
    end
    REG_WEATHER_CFG: begin
      value = '0;
      value[10:0] = 11'(stress_rng.below(600));
      value[20:16] = 5'(1 + stress_rng.below(16));
      if (illegal) value[20:16] = stress_rng.chance(0.5) ? 5'd0 : 5'(17 + stress_rng.below(15));
    end
    REG_RANGE_CFG: begin
      value[15:0] = 16'(stress_rng.chance(0.1) ? stress_rng.below(65536) : 36373 + stress_rng.below(4000));
      value[31:16] = 16'(stress_rng.chance(0.1) ? stress_rng.below(65536) : -40 + stress_rng.below(81));
    end
    REG_SNAP_CFG: value = 32'(stress_rng.below(LANES)) | (stress_rng.chance(0.7) ? 32'h100 : 32'h0);
    REG_DETECT_CFG: begin
      value = 32'(1 + stress_rng.below(32));
      if (illegal) value = stress_rng.chance(0.5) ? 32'h0 : 32'(33 + stress_rng.below(31));
    end
    default: ;
  endcase
  return value;
endfunction

function automatic logic [11:0] stress_any_address();
  case (stress_rng.below(8))
    0, 1: return REG_IRQ_STATUS;
    2: return 12'(REG_DROP_BASE + REG_DROP_LANE_STRIDE * stress_rng.below(LANES) +
                  4 * stress_rng.below(DROP_REASONS));
    3: return 12'(4 * stress_rng.below(13));
    4: return 12'(REG_FRAME_CFG + 4 * stress_rng.below(14));
    5: return 12'(4 * stress_rng.below(1024));
    default: return 12'(REG_FRAME_COUNT + 4 * stress_rng.below(8));
  endcase
endfunction

// Scenes: the usual random one, sometimes with a bright lane that turns hot
function automatic kl_scene stress_new_scene();
  kl_scene scene = random_scene();
  for (int pixel = 0; pixel < LANES; pixel++) scene.sun_rate[pixel] *= 0.5;
  if (stress_rng.chance(0.3)) scene.sun_rate[stress_rng.below(LANES)] = stress_rng.range(0.2, 0.6);
  return scene;
endfunction

// Shots up to the horizon: in order mostly, with repeats, skips, ID errors and long gaps
task automatic stress_plan(longint unsigned horizon, stress_profile_t profile);
  while (stress_planned < profile.shots && next_shot_edge < horizon) begin
    logic [7:0] id = next_id;
    int pick = stress_rng.below(1000);
    if (stress_scene_left <= 0) begin
      stress_scene = stress_new_scene();
      stress_scene_left = 4 + stress_rng.below(60);
    end
    if (pick < 25) id = next_id - 8'd1;
    else if (pick < 50) id = next_id + 8'(1 + stress_rng.below(6));
    else if (pick < 65) id = next_id + 8'(7 + stress_rng.below(248));
    if (next_shot_edge < edge_count + 4) next_shot_edge = edge_count + 4;
    plan_shot(stress_scene, stress_rng.below(FrameShots), id, 40);
    stress_scene_left--;
    stress_planned++;
    if (stress_rng.chance(0.01)) next_shot_edge += 64'(800 + stress_rng.below(4000));
    else if (stress_rng.chance(0.02)) next_shot_edge -= 64'(stress_rng.below(500));
  end
endtask

// Waits the given number of edges while the shot plan keeps ahead
task automatic stress_wait(int edges, stress_profile_t profile);
  longint unsigned wake_edge = edge_count + 64'(edges);
  stress_plan(wake_edge + 2000, profile);
  wait_edge(wake_edge);
endtask

// Backpressure on both streams, including holds long enough for overrun
function automatic void stress_sinks(stress_profile_t profile);
  if (stress_release_edge != 0) return;
  rec_sink.ready_rate = stress_rng.chance(0.2) ? 1.0 : stress_rng.range(0.05, 1.0);
  rec_sink.stall_rate = stress_rng.chance(0.5) ? 0.0 : stress_rng.range(1.0e-4, 5.0e-3);
  rec_sink.stall_max = 1 + stress_rng.below(500);
  snap_sink.ready_rate = stress_rng.chance(0.1) ? 0.0 : stress_rng.range(0.05, 1.0);
  snap_sink.stall_rate = stress_rng.chance(0.5) ? 0.0 : stress_rng.range(1.0e-4, 5.0e-3);
  snap_sink.stall_max = 1 + stress_rng.below(3000);
  if (stress_rng.chance(profile.stall_chance)) begin
    rec_sink.ready_rate = 0.0;
    rec_sink.stall_rate = 0.0;
    stress_release_edge = edge_count + 64'(2000 + stress_rng.below(profile.stall_max));
  end
endfunction

// One reset in mid-traffic, an APB access set up at the first edge out of it, then traffic again
task automatic stress_reset(bit final_reset);
  int hold = 1 + stress_rng.below(6);
  longint unsigned first;
  longint unsigned last;
  logic [31:0] data;
  logic [31:0] rdata;
  logic [11:0] address;
  bit write;
  bit slverr;
  longint unsigned done_edge;
  stress_profile_t quiet = '{
      shots: 0,
      shots_min: 8,
      shots_max: 64,
      action_gap: 0,
      stall_chance: 0.0,
      stall_max: 0,
      reset_chance: 0.0,
      write_chance: 0.0,
      read_chance: 0.0
  };

  @(negedge clk);
  first = edge_count;
  last  = first + 64'(hold - 1);
  rst_n = 1'b0;
  $fwrite(scene_fd, "reset %0d %0d\n", first, last);
  stress_resets++;
  stim.shots.delete();
  stress_new_tracker();
  stress_enable = 0;
  stress_reenable_edge = 0;
  stress_release_edge = 0;
  rec_check = new();
  rec_sink.consumer = rec_check;
  snap_check = new();
  snap_sink.consumer = snap_check;
  if (final_reset) drains_before = u_dut.u_hist_mon.drained_banks();

  // rst_n rises and the setup phase starts at the same falling edge
  wait_edge(last);
  fork
    begin
      wait_edge(last + 1);
      rst_n = 1'b1;
    end
  join_none
  write = stress_rng.chance(0.5);
  address = write ? 12'(REG_FRAME_CFG + 4 * stress_rng.below(14)) : stress_any_address();
  data = write ? stress_param_value(address, quiet) : '0;
  apb.transfer(write, address, data, rdata, slverr, done_edge);
  if (done_edge != last + 2) begin
    report_error($sformatf("APB access after reset ended at edge %0d, not %0d", done_edge, last + 2));
  end
  if (write && slverr !== stress_write_refused(address, data)) begin
    report_error($sformatf("APB write %03h after reset: pslverr %0b", address, slverr));
  end
  if (!write) begin
    $fwrite(scene_fd, "read %0d %03h %08h %0d\n", done_edge, address, rdata, slverr);
    if (slverr !== !stress_mapped(address)) begin
      report_error($sformatf("APB read %03h after reset: pslverr %0b", address, slverr));
    end
  end
  wait_init_done();
  $display("kl_tb: reset at edges %0d to %0d, %s of %03h as the first access", first, last,
           write ? "write" : "read", address);
endtask

// W1C of PARITY aimed at a parity error: at or after the clear, the bit stays set
task automatic stress_w1c_collision(int offset);
  longint unsigned write_edge = edge_count + 40;
  longint unsigned event_edge;
  logic [31:0] status;
  longint unsigned done_edge;
  int lane = stress_rng.below(LANES);
  if (stress_parity_set_delay < 0) return;
  event_edge = write_edge + 64'(stress_clear_delay - stress_parity_set_delay + offset);
  if (stim.tdc.next_free[lane] > event_edge) return;
  stim.tdc.push(lane, event_edge, (100 + stress_rng.below(1800)) * TICKS_PER_NS, 1'b1);
  wait_edge(write_edge - 2);
  stress_write(REG_IRQ_STATUS, 32'h1 << IRQ_PARITY, done_edge);
  if (done_edge != write_edge) return;
  wait_edge(write_edge + 24);
  stress_read(REG_IRQ_STATUS, status);
  stress_collisions++;
  if (offset >= 0 && status[IRQ_PARITY] !== 1'b1) begin
    report_error($sformatf(
                 "parity error %0d cycle(s) after the aligned W1C at edge %0d left PARITY clear",
                 offset,
                 write_edge
                 ));
  end
endtask

// Parity error to irq_o and W1C to irq_o, each through irq_o with only PARITY enabled
task automatic stress_calibrate();
  longint unsigned event_edge;
  longint unsigned done_edge;
  longint unsigned start;
  logic [31:0] unused;
  stress_write(REG_IRQ_ENABLE, 32'h1 << IRQ_PARITY, done_edge);
  stress_write(REG_IRQ_STATUS, 32'h7f, done_edge);
  event_edge = edge_count + 8;
  stim.tdc.push(0, event_edge, 1000 * TICKS_PER_NS, 1'b1);
  while (irq !== 1'b1 && edge_count < event_edge + 64) @(posedge clk);
  if (irq === 1'b1) stress_parity_set_delay = int'(edge_count - event_edge);
  @(negedge clk);
  wait_edge(edge_count + 4);
  stress_write(REG_IRQ_STATUS, 32'h1 << IRQ_PARITY, done_edge);
  while (irq !== 1'b0 && edge_count < done_edge + 64) @(posedge clk);
  if (irq === 1'b0) stress_clear_delay = int'(edge_count - done_edge);
  @(negedge clk);
  if (stress_parity_set_delay < 0 || stress_clear_delay < 0) begin
    report_error("irq_o did not follow IRQ_STATUS.PARITY");
  end
  stress_write(REG_IRQ_ENABLE, stress_irq_enable, done_edge);
  $display("kl_tb: parity error to irq_o %0d cycles, W1C to irq_o %0d cycles",
           stress_parity_set_delay, stress_clear_delay);
endtask

// One random action on the register file, the sinks or reset
task automatic stress_action(stress_profile_t profile);
  longint unsigned done_edge;
  logic [31:0] data;
  real pick = stress_rng.uniform();

  if (pick < profile.write_chance) begin
    logic [11:0] address = 12'(REG_FRAME_CFG + 4 * stress_rng.below(14));
    stress_write(address, stress_param_value(address, profile), done_edge);
    return;
  end
  pick -= profile.write_chance;
  if (pick < profile.read_chance) begin
    stress_read(stress_any_address(), data);
    return;
  end
  pick -= profile.read_chance;
  if (pick < profile.reset_chance) begin
    stress_reset(0);
    return;
  end
  case (stress_rng.below(9))
    0, 1: stress_write(REG_IRQ_STATUS, stress_rng.next(), done_edge);
    2: stress_write(REG_CTRL, 32'h2 | 32'(stress_enable), done_edge);
    3: begin
      stress_irq_enable = stress_rng.chance(0.5) ? 32'h7f : 32'(stress_rng.next());
      stress_write(REG_IRQ_ENABLE, stress_irq_enable, done_edge);
    end
    4: begin
      if (stress_enable && stress_reenable_edge == 0) begin
        stress_write(REG_CTRL, 32'h0, done_edge);
        stress_enable = 0;
        stress_reenable_edge = edge_count + 64'(20 + stress_rng.below(4000));
      end
    end
    5: stress_sinks(profile);
    6: stress_w1c_collision(stress_rng.below(3) - 1);
    7: stress_write(REG_CTRL, {30'h0, stress_rng.chance(0.5), stress_enable}, done_edge);
    default: begin
      logic [11:0] address = (stress_rng.below(3) == 0) ? REG_IRQ_STATUS : stress_any_address();
      stress_read(address, data);
    end
  endcase
endtask

// Common body: random traffic over the shot budget, the closing reads, then a reset and one
// quiet frame that the common end-of-test checks can predict
task automatic stress_run(stress_profile_t profile);
  longint unsigned done_edge;
  longint unsigned deadline;
  logic [31:0] data;
  int expected;

  stress_rng = rng.fork_stream();
  stress_new_tracker();
  stress_monitor_on = 1;
  snap_check.pixel = -1;
  configure(4, 0, BINS - 1, 0);
  stress_calibrate();
  stim.tdc.parity_error_rate = stress_rng.chance(0.3) ? 0.0 : stress_rng.range(1.0e-5, 1.0e-3);
  write_reg(REG_SNAP_CFG, 32'h100 | 32'(stress_rng.below(LANES)));
  enable();
  stress_enable = 1;
  stress_sinks(profile);

  while (stress_planned < profile.shots || !stim.idle()) begin
    stress_wait(1 + int'(stress_rng.exponential(real'(profile.action_gap))), profile);
    if (stress_release_edge != 0 && edge_count >= stress_release_edge) begin
      stress_release_edge = 0;
      stress_sinks(profile);
    end
    if (!stress_enable && stress_reenable_edge != 0 && edge_count >= stress_reenable_edge) begin
      stress_write(REG_CTRL, 32'h1, done_edge);
      stress_enable = 1;
      stress_reenable_edge = 0;
    end
    if (rst_n === 1'b1 && !stress_enable && stress_reenable_edge == 0) begin
      // Back from a reset: configure again before the laser restarts
      configure(4, 0, BINS - 1, 0);
      write_reg(REG_IRQ_ENABLE, stress_irq_enable);
      stress_write(REG_CTRL, 32'h1, done_edge);
      stress_enable = 1;
    end
    stress_action(profile);
  end

  // Closing: every frame out, then every statistic read
  if (!stress_enable) begin
    stress_write(REG_CTRL, 32'h1, done_edge);
    stress_enable = 1;
  end
  if (stress_tracker.waits_for_shots(edge_count)) stress_write(REG_CTRL, 32'h0, done_edge);
  stress_release_edge = 0;
  rec_sink.ready_rate = 1.0;
  rec_sink.stall_rate = 0.0;
  snap_sink.ready_rate = 1.0;
  snap_sink.stall_rate = 0.0;
  expected = stress_tracker.frames * LANES;
  deadline = edge_count + 64'(ListenTimeout + 8 * DrainAllowance);
  if (edge_limit < deadline + 1000) edge_limit = deadline + 1000;
  while (rec_check.records < expected) begin
    @(negedge clk);
    if (edge_count > deadline) begin
      $fatal(1, "watchdog: %0d of %0d records by edge %0d", rec_check.records, expected,
             edge_count);
    end
  end
  wait_edge(edge_count + 64'(4 * SNAP_BEATS));
  for (int address = 0; address <= int'(REG_LAST_FRAME); address += 4) stress_read(12'(address), data);
  for (int lane = 0; lane < LANES; lane++) begin
    for (int reason = 0; reason < DROP_REASONS; reason++) begin
      stress_read(12'(REG_DROP_BASE + REG_DROP_LANE_STRIDE * lane + 4 * reason), data);
    end
  end
  $fwrite(scene_fd, "settled %0d\n", edge_count);
  $display("kl_tb: %0d shots, %0d frames in the last segment, %0d resets, %0d aimed W1C",
           stress_planned, stress_tracker.frames, stress_resets, stress_collisions);

  // A quiet frame after a last reset, for the end-of-test checks
  stress_reset(1);
  stim.tdc.parity_error_rate = 0.0;
  stim.tdc.parity_errors = '{default: 0};
  expected_overruns = 0;
  expected_overrun_drops = '{default: 0};
  configure(4, 0, BINS - 1, 0);
  enable();
  plan_frame(two_target_scene(0.01), 0);
endtask

task automatic test_stress_frames();
  stress_profile_t profile = '{
      shots: 700,
      shots_min: 8,
      shots_max: 64,
      action_gap: 1500,
      stall_chance: 0.05,
      stall_max: 20000,
      reset_chance: 0.0,
      write_chance: 0.4,
      read_chance: 0.2
  };
  stress_run(profile);
endtask

task automatic test_stress_overrun();
  stress_profile_t profile = '{
      shots: 600,
      shots_min: 1,
      shots_max: 24,
      action_gap: 2000,
      stall_chance: 0.5,
      stall_max: 60000,
      reset_chance: 0.0,
      write_chance: 0.25,
      read_chance: 0.2
  };
  stress_run(profile);
endtask

task automatic test_stress_regs();
  stress_profile_t profile = '{
      shots: 500,
      shots_min: 4,
      shots_max: 32,
      action_gap: 300,
      stall_chance: 0.1,
      stall_max: 30000,
      reset_chance: 0.004,
      write_chance: 0.2,
      read_chance: 0.35
  };
  stress_run(profile);
endtask

`KL_TEST(stress_frames)
`KL_TEST(stress_overrun)
`KL_TEST(stress_regs)
