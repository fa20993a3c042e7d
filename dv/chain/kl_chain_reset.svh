// Long resets of the correlator that take strobes away from the core's open frame

// FRAME_OPEN follows a strobe, timeout or write within four cycles
localparam int StatusSettle = 8;

// STATUS.FRAME_OPEN and FRAME_COUNT against the frame tracker, read away from any strobe
task automatic expect_core_frame(bit open, string what);
  logic [31:0] status;
  logic [31:0] count;
  while (stim.shots.size() != 0 && stim.shots[0].edge_index <= edge_count + 16) begin
    wait_edge(stim.shots[0].edge_index + 64'(XcLatency + StatusSettle));
  end
  read_reg(REG_STATUS, status);
  read_reg(REG_FRAME_COUNT, count);
  tracker.expire(edge_count);
  if (tracker.open != open) begin
    $fatal(1, "%s: the tracker has the frame %s", what, tracker.open ? "open" : "closed");
  end
  if (status[1] !== open) begin
    report_error($sformatf("%s: STATUS.FRAME_OPEN reads %0b at edge %0d", what, status[1],
                           edge_count));
  end
  if (count[11:0] !== 12'(tracker.frames)) begin
    report_error($sformatf("%s: FRAME_COUNT reads %0d, %0d frames opened", what, count[11:0],
                           tracker.frames));
  end
  $display("kl_chain_tb: %s: frame %s at edge %0d, span %0d, %0d frames opened", what,
           open ? "open" : "closed", edge_count, tracker.span, tracker.frames);
endtask

// The correlator in reset from edge first through the strobes of lost shots after the core's last
// strobe. Once the core's listen timeout has passed, the frame is checked: open when its span is
// below SHOTS_PER_FRAME, closed by the timeout otherwise. With close_by_enable, a clear of
// CTRL.ENABLE then closes it with the short flag and ENABLE is set again before the reset ends.
task automatic hold_xcorr_reset(longint unsigned first, int lost, bit close_by_enable,
                                string what);
  longint unsigned last = first + 64'(lost * ShotPeriod + rng.below(200)) - 1;
  longint unsigned core_strobe;
  bit below_span;
  wait_edge(first);
  core_strobe = tracker.last_strobe;
  below_span = tracker.open && tracker.span < FrameShots;
  if (!tracker.open || first < core_strobe || first >= core_strobe + 64'(ListenTimeout - 16)) begin
    $fatal(1, "%s: reset at edge %0d does not follow an open frame's last strobe at %0d", what,
           first, core_strobe);
  end
  if (last + 1 >= core_strobe - XcLatency + 64'((lost + 1) * ShotPeriod)) begin
    $fatal(1, "%s: reset to edge %0d takes the strobe after the lost ones", what, last);
  end
  xc_rst_n = 1'b0;
  $fwrite(scene_fd, "xreset %0d %0d\n", first, last);
  $display("kl_chain_tb: %s: correlator reset from edge %0d to %0d, span %0d", what, first, last,
           tracker.span);

  wait_edge(core_strobe + 64'(ListenTimeout + StatusSettle));
  expect_core_frame(below_span, {what, ", after the listen timeout"});
  if (close_by_enable) begin
    write_reg(REG_CTRL, 32'h0);
    wait_edge(edge_count + StatusSettle);
    expect_core_frame(0, {what, ", after ENABLE was cleared"});
    enable_top();
  end
  if (edge_count > last) $fatal(1, "%s: the checks ran past the reset", what);

  wait_edge(last + 1);
  xc_rst_n = 1'b1;
  configure_xcorr(1, 1);
endtask

// Three long resets of the correlator after the short one of test_xreset. In frame 2 the frame
// waits through the lost strobes and goes on with a skip, in frame 4 a clear of ENABLE closes it
// short, and in a later frame that has reached its span the listen timeout closes it. Shots are
// planned from first_edge one period apart, 512 of them.
task automatic xreset_long_holds(longint unsigned first_edge);
  int shot;
  int lost;
  int opened;
  longint unsigned strobe;

  // Frame open below its span, strobes resume
  shot = 2 * FrameShots + 10 + rng.below(30);
  lost = 1 + rng.below(3);
  hold_xcorr_reset(shot_edge(first_edge, shot) + 64'(100 + rng.below(300)), lost, 0,
                   "strobes resume");
  wait_edge(shot_edge(first_edge, shot + lost + 1) + 64'(XcLatency + StatusSettle));
  expect_core_frame(1, "strobes resume, after the next strobe");

  // Frame open below its span, closed by a clear of ENABLE
  shot = 4 * FrameShots + 10 + rng.below(30);
  lost = 1 + rng.below(3);
  hold_xcorr_reset(shot_edge(first_edge, shot) + 64'(100 + rng.below(300)), lost, 1,
                   "ENABLE clear");
  wait_edge(shot_edge(first_edge, shot + lost + 1) + 64'(XcLatency + StatusSettle));
  expect_core_frame(1, "ENABLE clear, new frame at the next strobe");

  // Frame at its span, closed by the listen timeout. The frame that opens right after the short
  // one finds both banks taken and is dropped, so we take a later one.
  opened = tracker.frames;
  while (!(tracker.open && tracker.span >= FrameShots && tracker.frames > opened)) begin
    @(negedge clk);
  end
  strobe = tracker.last_strobe;
  lost = 1 + rng.below(2);
  hold_xcorr_reset(strobe + 64'(50 + rng.below(400)), lost, 0, "span reached");
  wait_edge(strobe + 64'((lost + 1) * ShotPeriod + StatusSettle));
  expect_core_frame(1, "span reached, new frame at the next strobe");
endtask
