// Directed tests for cover points that the other tests leave open

// Reset in the second frame, then a write of SNAP_CFG whose setup phase is at the first edge out of
// reset. The snapshots of the frames after reset must follow it.
task automatic test_reset_apb();
  kl_scene scene;
  kl_frame_tracker tracker;
  int hold = 2 + rng.below(4);
  int pixel = rng.below(LANES);
  logic [31:0] snap_cfg = 32'h100 | 32'(pixel);
  longint unsigned reset_edge;
  longint unsigned first;
  longint unsigned last;
  longint unsigned write_edge;

  ctl_start();
  configure(4, 0, BINS - 1, 0);
  rec_sink.ready_rate = rng.range(0.4, 0.9);
  enable();
  scene = ctl_scene();
  for (int shot = 0; shot < 2 * FrameShots; shot++) begin
    if (shot == FrameShots + 8 + rng.below(40)) reset_edge = next_shot_edge + 64'(rng.below(600));
    plan_shot(scene, shot % FrameShots, next_id, 0);
  end

  // Reset from the chosen edge on, with lane events still arriving
  wait_edge(reset_edge);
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
  ctl_extend_watchdog(64'(4 * FrameShots * ShotPeriod + 3 * DrainAllowance));

  // Setup phase at the first edge out of reset, access phase at the second
  wait_edge(last);
  @(negedge clk);
  rst_n = 1'b1;
  apb_bus.psel = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite = 1'b1;
  apb_bus.paddr = REG_SNAP_CFG;
  apb_bus.pwdata = snap_cfg;
  apb_bus.pstrb = 4'hf;
  apb_bus.pprot = 3'b000;
  @(posedge clk);
  if (edge_count != last + 1) $fatal(1, "reset release at edge %0d, not %0d", edge_count, last + 1);
  @(negedge clk);
  apb_bus.penable = 1'b1;
  write_edge = edge_count;
  @(posedge clk);
  if (apb_bus.pready !== 1'b1) report_error("pready low for a setup phase at the first edge");
  if (apb_bus.pslverr !== 1'b0) report_error("pslverr on the write of SNAP_CFG after reset");
  $fwrite(scene_fd, "apb %0d %03h %08h\n", write_edge, REG_SNAP_CFG, snap_cfg);
  @(negedge clk);
  apb.idle();
  expect_reg(REG_SNAP_CFG, 32'hffff_ffff, snap_cfg, "SNAP_CFG written at the first edge");

  // Traffic again once INIT_DONE is up
  wait_init_done();
  configure(4, 0, BINS - 1, 0);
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
  $display("kl_tb: reset at edges %0d to %0d, SNAP_CFG written at edge %0d", first, last,
           write_edge);
endtask

task automatic run_cover_test(string name, output bit handled);
  handled = 1;
  case (name)
    "reset_apb": test_reset_apb();
    default: handled = 0;
  endcase
endtask
