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

// An APB access under way when reset ends, and the register read back after it
typedef struct {
  string       name;
  bit          write;
  logic [11:0] address;
  logic [31:0] data;
  logic [3:0]  strobe;
  bit          error;
  logic [11:0] check_address;
  logic [31:0] check_value;
} reset_access_t;

localparam int ResetAccessKinds = 6;
localparam int ResetAccessLegal = ResetAccessKinds - 1;

// Writable registers for the partial-strobe write, with their reset values
localparam logic [11:0] ResetAccessPartial[5] = '{
    REG_IRQ_ENABLE,
    REG_HOT_CFG,
    REG_PILEUP_CFG,
    REG_TAPS,
    REG_RANGE_CFG
};
localparam logic [31:0] ResetAccessPartialReset[5] = '{
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0008,
    32'h0103_0301,
    32'hfff8_95e5
};

function automatic reset_access_t reset_access_case(int kind, int shots);
  reset_access_t access = '{
      name: "",
      write: 1'b1,
      address: '0,
      data: 32'(rng.next()),
      strobe: 4'hf,
      error: 1'b1,
      check_address: '0,
      check_value: '0
  };
  int pick = rng.below(5);
  case (kind)
    0: begin
      access.name = "read of BUILD";
      access.write = 1'b0;
      access.address = REG_BUILD;
      access.error = 1'b0;
      access.check_address = REG_BUILD;
      access.check_value = ctl_build_value();
    end
    1: begin
      access.name = "read of 0F0";
      access.write = 1'b0;
      access.address = 12'h0f0;
    end
    2: begin
      access.name = "write of BUILD";
      access.address = REG_BUILD;
      access.check_address = REG_BUILD;
      access.check_value = ctl_build_value();
    end
    3: begin
      access.name = "write of FRAME_CFG with SHOTS_PER_FRAME 0";
      access.address = REG_FRAME_CFG;
      access.data[15:0] = 16'h0;
      access.check_address = REG_FRAME_CFG;
      access.check_value = 32'h02bc_0040;
    end
    4: begin
      access.name = $sformatf("write of %03h with pstrb 3", ResetAccessPartial[pick]);
      access.address = ResetAccessPartial[pick];
      access.data = ~ResetAccessPartialReset[pick];
      access.strobe = 4'h3;
      access.check_address = ResetAccessPartial[pick];
      access.check_value = ResetAccessPartialReset[pick];
    end
    default: begin
      access.name = "write of FRAME_CFG";
      access.address = REG_FRAME_CFG;
      access.data = {16'(ListenTimeout), 16'(shots)};
      access.error = 1'b0;
      access.check_address = REG_FRAME_CFG;
      access.check_value = access.data;
    end
  endcase
  if (!access.write) begin
    access.data   = '0;
    access.strobe = 4'h0;
  end
  return access;
endfunction

// A logged read for the model, with the error the register table gives
task automatic reset_access_read(logic [11:0] address, output logic [31:0] data);
  longint unsigned done_edge;
  bit slverr;
  apb.transfer(1'b0, address, '0, data, slverr, done_edge);
  $fwrite(scene_fd, "read %0d %03h %08h %0d\n", done_edge, address, data, slverr);
  if (slverr !== !stress_mapped(address)) begin
    report_error($sformatf("APB read %03h at edge %0d: pslverr %0b", address, done_edge, slverr));
  end
endtask

// Traffic settings after a reset. FRAME_CFG is left alone where the access at the end of reset
// wrote it, so that its frames show whether the write took effect.
task automatic reset_access_setup(int shots, bit write_frame_cfg);
  logic [31:0] shot_cfg = '0;
  shot_cfg[7:0]   = 8'(stim.tracker.skip_max);
  shot_cfg[20:16] = 5'd4;
  if (write_frame_cfg) ctl_frame_cfg(shots);
  else ctl_set_frame_shots(shots);
  write_reg(REG_SHOT_CFG, shot_cfg);
  write_reg(REG_IRQ_ENABLE, 32'h7f);
  stim.tracker.listen_timeout = ListenTimeout;
  stim.plant.spad_count = 4;
  stim.tdc.deliver_limit = ListenTimeout - 1;
endtask

// Resets of kl_top alone, each cutting two short frames at a random point. The last edge of each
// reset holds the setup phase of one access, which must wait at the first edge out of reset and end
// at the second with the response of any other access. The legal FRAME_CFG write comes last, and
// the frames after it must use it.
task automatic test_reset_access();
  kl_scene scene;
  kl_frame_tracker tracker;
  int order[ResetAccessKinds];
  int shots = 8 + rng.below(17);
  int hold;
  longint unsigned reset_edge;
  longint unsigned first;
  longint unsigned last;
  longint unsigned done_edge;
  logic [31:0] data;
  reset_access_t access;

  foreach (order[index]) order[index] = index;
  for (int index = ResetAccessLegal - 1; index > 0; index--) begin
    int other = rng.below(index + 1);
    int kept = order[index];
    order[index] = order[other];
    order[other] = kept;
  end

  ctl_start();
  reset_access_setup(shots, 1'b1);
  rec_sink.ready_rate = rng.range(0.4, 0.9);
  enable();
  scene = ctl_scene();

  foreach (order[index]) begin
    // Two frames, then the reset in the second, while its records drain or once they are out
    for (int shot = 0; shot < 2 * shots; shot++) begin
      if (shot == shots)
        reset_edge = next_shot_edge + 64'(rng.below(shots * ShotPeriod + 2 * ProcessTarget));
      plan_shot(scene, shot % shots, next_id, 0);
    end
    shots  = 8 + rng.below(17);
    access = reset_access_case(order[index], shots);
    hold   = 1 + rng.below(4);

    wait_edge(reset_edge);
    first = edge_count;
    last  = first + 64'(hold - 1);
    rst_n = 1'b0;
    $fwrite(scene_fd, "reset %0d %0d\n", first, last);
    drains_before = u_dut.u_hist_mon.drained_banks();
    stim.shots.delete();
    tracker = new();
    stim.tracker = tracker;
    apb.tracker = tracker;
    ctl_records = new();
    rec_check = ctl_records;
    rec_sink.consumer = ctl_records;
    snap_check = new();
    snap_check.pixel = -1;
    snap_sink.consumer = snap_check;
    ctl_extend_watchdog(64'(4 * shots * ShotPeriod + 3 * DrainAllowance));

    // Setup phase at the last edge of reset, access phase from the first edge out of it
    wait_edge(last);
    apb_bus.psel = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = access.write;
    apb_bus.paddr = access.address;
    apb_bus.pwdata = access.data;
    apb_bus.pstrb = access.strobe;
    apb_bus.pprot = 3'(rng.below(8));
    @(negedge clk);
    rst_n = 1'b1;
    apb_bus.penable = 1'b1;
    @(posedge clk);
    if (edge_count != last + 1)
      $fatal(1, "reset release at edge %0d, not %0d", edge_count, last + 1);
    if (apb_bus.pready !== 1'b0)
      report_error($sformatf("%s: pready high at the first edge out of reset", access.name));
    @(negedge clk);
    done_edge = edge_count;
    @(posedge clk);
    if (apb_bus.pready !== 1'b1)
      report_error($sformatf("%s: pready low at the second edge out of reset", access.name));
    if (apb_bus.pslverr !== access.error) begin
      report_error($sformatf(
                   "%s at the end of reset: pslverr %b, expected %b",
                   access.name,
                   apb_bus.pslverr,
                   access.error
                   ));
    end
    if (access.write) begin
      $fwrite(scene_fd, "apb %0d %03h %08h %01h %0d\n", done_edge, access.address, access.data,
              access.strobe, apb_bus.pslverr);
    end else begin
      $fwrite(scene_fd, "read %0d %03h %08h %0d\n", done_edge, access.address, apb_bus.prdata,
              apb_bus.pslverr);
      if ($isunknown(apb_bus.prdata)) report_error($sformatf("%s: prdata unknown", access.name));
      else if (!access.error && apb_bus.prdata !== access.check_value) begin
        report_error($sformatf(
                     "%s at the end of reset: prdata %08h, expected %08h",
                     access.name,
                     apb_bus.prdata,
                     access.check_value
                     ));
      end
    end
    @(negedge clk);
    apb.idle();

    // Nothing changed but what the legal write wrote
    if (access.write) begin
      reset_access_read(access.check_address, data);
      if (data !== access.check_value) begin
        report_error($sformatf(
                     "%s at the end of reset: %03h reads %08h, expected %08h",
                     access.name,
                     access.check_address,
                     data,
                     access.check_value
                     ));
      end
    end

    // Traffic again once INIT_DONE is up
    wait_init_done();
    reset_access_setup(shots, order[index] != ResetAccessLegal);
    enable();
    $display("kl_tb: reset at edges %0d to %0d, %s ended at edge %0d", first, last, access.name,
             done_edge);
  end

  for (int shot = 0; shot < 2 * shots; shot++) plan_shot(scene, shot % shots, next_id, 0);
  ctl_settle();
  ctl_expect_drop_counters();
endtask

// These read the sequencer's bank states, which a netlist does not keep by name
`ifndef KL_GATE_LEVEL

// Bank states as the sequencer encodes them
localparam logic [1:0] CoverBankFree = 2'd0;
localparam logic [1:0] CoverBankFull = 2'd2;
localparam logic [1:0] CoverBankDraining = 2'd3;

typedef logic [1:0] cover_banks_t[BANKS];

// Waits until the registers have taken the next edge and returns the bank states, which are then
// those sampled at the following edge, edge_count
task automatic cover_settle_edge(output cover_banks_t banks);
  @(posedge clk);
  #(HalfPeriod / 2);
  foreach (banks[bank]) banks[bank] = 2'(u_dut.u_frame_seq.bank_state_q[bank]);
endtask

// One-shot frames with the record sink stopped. Frame A leaves all its records in the output FIFO
// and frees bank 0, frame B drains bank 1 until the FIFO is full, and frame C takes bank 0 and
// waits FULL. Returns B's bank once pass 1 has read all its lanes and the engines have gone quiet.
task automatic cover_hold_draining(kl_scene scene, output int held);
  cover_banks_t banks;
  longint unsigned deadline;

  rec_sink.ready_rate = 0.0;
  held = -1;
  next_shot_edge = edge_count + 16;
  repeat (2) plan_shot(scene, 0, next_id, 0);
  wait_edge(next_shot_edge + 64'(ListenTimeout));
  deadline = edge_count + 64'(2 * DrainAllowance);
  while (held < 0) begin
    cover_settle_edge(banks);
    for (int bank = 0; bank < BANKS; bank++) begin
      if (banks[bank] == CoverBankDraining && banks[1-bank] == CoverBankFree) held = bank;
    end
    if (held < 0 && edge_count > deadline) $fatal(1, "no bank was freed by edge %0d", edge_count);
  end
  next_shot_edge = edge_count + 16;
  plan_shot(scene, 0, next_id, 0);

  deadline = edge_count + 64'(DrainAllowance);
  do begin
    cover_settle_edge(banks);
    if (edge_count > deadline) begin
      $fatal(1, "edge %0d: banks %0d and %0d, %0d lanes read, FIFO full %b", edge_count, banks[0],
             banks[1], u_dut.u_frame_seq.u_kl_seqrec_chk.g_sequencer.lanes_read_q[held],
             u_dut.u_record.u_record_cov.fifo_full);
    end
  end while (!(banks[held] == CoverBankDraining && banks[1-held] == CoverBankFull &&
               u_dut.u_frame_seq.u_kl_seqrec_chk.g_sequencer.lanes_read_q[held] == LANES &&
               u_dut.u_record.u_record_cov.fifo_full));

  // Pass 2 of the last pixels may still be running, so give it time to finish
  wait_edge(edge_count + 64'(ProcessTarget / 4));
  if (u_dut.u_record.u_record_cov.fifo_full !== 1'b1) $fatal(1, "the output FIFO is no longer full");
endtask

// Lets the sink take a beat at every edge from release_edge on, and returns the edge at which the
// held bank is freed, with the strobe edges met on the way. The other bank must stay held.
task automatic cover_release(longint unsigned release_edge, int held, output longint unsigned freed,
                             output longint unsigned strobes[$]);
  cover_banks_t banks;
  cover_banks_t previous;
  int unsigned accepted;
  longint unsigned deadline = release_edge + 64'(DrainAllowance);

  if (edge_count + 4 > release_edge) $fatal(1, "release at edge %0d planned too late", release_edge);
  wait_edge(release_edge - 1);
  @(posedge clk);
  #(HalfPeriod / 2);
  accepted = rec_sink.accepted;
  rec_sink.ready_rate = 1.0;
  strobes.delete();
  foreach (banks[bank]) banks[bank] = 2'(u_dut.u_frame_seq.bank_state_q[bank]);
  do begin
    previous = banks;
    cover_settle_edge(banks);
    if (shot_strobe === 1'b1) strobes.push_back(edge_count - 1);
    if (edge_count == release_edge + 1 && rec_sink.accepted != accepted + 1) begin
      report_error($sformatf("the sink took no beat at the release edge %0d", release_edge));
    end
    if (edge_count > deadline) $fatal(1, "bank %0d was not freed by edge %0d", held, edge_count);
  end while (banks[held] != CoverBankFree);
  freed = edge_count - 1;
  if (previous[held] != CoverBankDraining || previous[1-held] != CoverBankFull ||
      banks[1-held] != CoverBankFull) begin
    report_error($sformatf("banks %0d %0d and then %0d %0d around the freeing edge %0d", previous[0],
                           previous[1], banks[0], banks[1], freed));
  end
endtask

// A bank is freed at edge t, a frame opened at t - 2 must find no bank and one opened at t - 1
// must take it. The bench cannot see t coming, but the run is deterministic: a first pass measures
// t from the release of the sink, and a second pass in the same state aims the strobes.
task automatic test_bank_freed();
  kl_scene scene;
  int held;
  int held_again;
  longint unsigned release_edge;
  longint unsigned freed;
  longint unsigned delay;
  longint unsigned strobes[$];
  longint unsigned expected_strobes[$];
  int dropped[$];
  int expected_dropped[$] = '{6};

  ctl_start();
  configure(16, 0, BINS - 1, 0);
  ctl_frame_cfg(1);
  enable();
  scene = ctl_bright_scene();

  // Frames 0 to 2, the freeing delay measured
  cover_hold_draining(scene, held);
  release_edge = edge_count + 32;
  ctl_extend_watchdog(64'(2 * DrainAllowance));
  cover_release(release_edge, held, freed, strobes);
  delay = freed - release_edge;
  if (delay < 2) $fatal(1, "bank freed %0d edges after the release, too soon to aim at", delay);
  ctl_settle();

  // Frames 3 to 5 in the same state, then frame 6 at t - 2 and frame 7 at t - 1
  cover_hold_draining(scene, held_again);
  if (held_again != held) $fatal(1, "bank %0d held in the second pass, %0d in the first",
                                 held_again, held);
  release_edge = edge_count + 32;
  expected_strobes = '{release_edge + delay - 2, release_edge + delay - 1};
  stim.add_shot(expected_strobes[0], next_id, 0, scene);
  stim.add_shot(expected_strobes[1], next_id + 8'd1, 0, scene);
  next_id += 8'd2;
  ctl_extend_watchdog(64'(ListenTimeout + 3 * DrainAllowance));
  cover_release(release_edge, held, freed, strobes);
  if (freed != release_edge + delay) begin
    report_error($sformatf("bank %0d freed at edge %0d, %0d edges after the release, not %0d",
                           held, freed, freed - release_edge, delay));
  end
  if (strobes != expected_strobes) begin
    string seen = "";
    foreach (strobes[index]) seen = {seen, $sformatf(" %0d", strobes[index])};
    report_error($sformatf("strobes at edges%s, expected at %0d and %0d", seen,
                           expected_strobes[0], expected_strobes[1]));
  end

  ctl_settle();
  ctl_take_overruns(dropped);
  if (dropped != expected_dropped) begin
    report_error($sformatf(
                 "dropped frames %p, expected %p: bank %0d was freed at edge %0d, so the strobe at %0d must find no bank and the one at %0d must take it",
                 dropped,
                 expected_dropped,
                 held,
                 freed,
                 freed - 2,
                 freed - 1
                 ));
  end
  ctl_expect_drop_counters();
  $display("kl_tb: bank %0d freed %0d edges after the release, at edge %0d, strobes at %0d and %0d",
           held, delay, freed, expected_strobes[0], expected_strobes[1]);
endtask
`endif

// The largest span the frame rules allow: 399 shots of a 400-shot frame and then a skip of 254
// missed shots, which close it at 653. A strobe closes a frame once its span has reached
// SHOTS_PER_FRAME, so no frame gets near the saturation at 4,095.
task automatic test_span_limit();
  kl_scene scene;
  int missed = 254;
  int span_max = SPF_MAX - 1 + missed;
  logic [31:0] data;

  ctl_start();
  stim.tracker.skip_max = 255;
  configure(16, 0, BINS - 1, 0);
  ctl_frame_cfg(SPF_MAX);
  enable();
  scene = ctl_bright_scene();
  for (int shot = 0; shot < SPF_MAX - 1; shot++) plan_shot(scene, shot % FrameShots, next_id, 0);
  plan_shot(scene, 0, next_id + 8'(missed), 0);

  // Frame 1 is opened by the skip and runs on until frame 0 is out, then ENABLE closes it short
  for (int shot = 1; shot < FrameShots / 2; shot++) plan_shot(scene, shot, next_id, 0);
  ctl_settle();
  if (stim.tracker.frames != 2 || stim.tracker.missing != missed) begin
    report_error(
        $sformatf(
        "%0d frames and %0d missed shots planned", stim.tracker.frames, stim.tracker.missing));
  end
  ctl_expect_flag(0, ST_LONG_BIT, 1, "LONG");
  ctl_expect_flag(0, ST_SKIP_BIT, 1, "SKIP");
  ctl_expect_flag(1, ST_LONG_BIT, 0, "LONG");
  ctl_expect_flag(1, ST_SHORT_BIT, 1, "SHORT");
  read_reg(REG_MISSING_COUNT, data);
  if (data[11:0] != 12'(missed)) begin
    report_error($sformatf("MISSING_COUNT reads %0d, expected %0d", data[11:0], missed));
  end
  ctl_expect_drop_counters();
  $display("kl_tb: frame 0 planned to close at a span of %0d", span_max);
endtask

`KL_TEST(reset_apb)
`KL_TEST(reset_access)
`ifndef KL_GATE_LEVEL
`KL_TEST(bank_freed)
`endif
`KL_TEST(span_limit)
