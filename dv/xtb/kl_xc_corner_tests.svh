// Corner tests of the correlator, each with direct checks of what it can predict

int  corner_table[CODE_ENTRIES];
int  corner_index = 0;
bit  corner_code = 0;
int  corner_span = 0;

// Expected lane outputs as kl_top samples them
typedef struct {
  longint unsigned edge_index;
  int              lane;
  bit              valid;
  int              stamp;
  bit              parity;
} expected_out_t;
expected_out_t expected_outs[$];

function automatic void expect_out(longint unsigned edge_index, int lane, bit valid, int stamp,
                                   bit parity);
  expected_outs.push_back('{edge_index: edge_index, lane: lane, valid: valid, stamp: stamp,
                            parity: parity});
endfunction

// At the falling edge before edge e the outputs hold what kl_top samples at e
always @(negedge clk) begin
  expected_out_t item;
  for (int index = expected_outs.size() - 1; index >= 0; index--) begin
    item = expected_outs[index];
    if (item.edge_index > edge_count) continue;
    expected_outs.delete(index);
    if (item.edge_index < edge_count) begin
      report_error($sformatf("output check of edge %0d planned too late", item.edge_index));
    end else if (evt_valid[item.lane] !== item.valid) begin
      report_error($sformatf("lane %0d at edge %0d: valid %b, expected %b", item.lane,
                             item.edge_index, evt_valid[item.lane], item.valid));
    end else if (item.valid && (evt_time[item.lane*TsW+:TsW] !== TsW'(item.stamp) ||
                                evt_parity[item.lane] !== item.parity)) begin
      report_error($sformatf("lane %0d at edge %0d: time %0d parity %b, expected %0d parity %b",
                             item.lane, item.edge_index, evt_time[item.lane*TsW+:TsW],
                             evt_parity[item.lane], item.stamp, item.parity));
    end
  end
end

function automatic int span_mask(int span);
  return (1 << ((span > SPAN_LOG2_MAX) ? SPAN_LOG2_MAX : span)) - 1;
endfunction

function automatic int raw_limit(int span);
  return 8 * (LISTEN_NS + span_mask(span) + 1);
endfunction

// NBINS, the monitor's raw bins of 16 ns up to 2,048 ns plus the span
function automatic int nbins_of(int span);
  return 128 + (span_mask(span) + 16) / 16;
endfunction

// 0 for set A, 1 for set B: the top bit of the delay within the span
function automatic int set_of(int delay, int span);
  int clamped = (span > SPAN_LOG2_MAX) ? SPAN_LOG2_MAX : span;
  return (clamped == 0) ? 0 : (delay >> (clamped - 1)) & 1;
endfunction

function automatic bit even_parity(int stamp);
  return ^TsW'(stamp);
endfunction

function automatic int corner_next_delay();
  return corner_code ? (corner_table[corner_index] & span_mask(corner_span)) : 0;
endfunction

task automatic put_entry(int entry, logic [31:0] value);
  write_reg(12'(XC_TABLE_BASE + 4 * entry), value);
  corner_table[entry] = int'(value[DELAY_W-1:0]);
endtask

task automatic put_ctrl(bit code_en, bit mon_en, int span, bit seq_clear, bit stat_clear);
  logic [31:0] ctrl = ctrl_value(code_en, mon_en, span);
  ctrl[CTRL_SEQ_CLEAR] = seq_clear;
  ctrl[CTRL_STAT_CLEAR] = stat_clear;
  write_reg(XC_CTRL, ctrl);
  corner_code = code_en;
  corner_span = span;
  if (seq_clear) corner_index = 0;
endtask

task automatic expect_reg(logic [11:0] address, logic [31:0] mask, logic [31:0] value,
                          string what);
  logic [31:0] data;
  read_reg(address, data);
  if ((data & mask) !== (value & mask)) begin
    report_error($sformatf("%s: %03h reads %08h, expected %08h under mask %08h", what, address,
                           data, value, mask));
  end
endtask

task automatic expect_port(int value, string what);
  if (code_delay !== DELAY_W'(value)) begin
    report_error($sformatf("%s: code delay %0d at edge %0d, expected %0d", what, code_delay,
                           edge_count, value));
  end
endtask

// Index and next delay on STATUS and on the port
task automatic check_sequence(string what);
  expect_port(corner_next_delay(), what);
  expect_reg(XC_STATUS, 32'h0003_ffff, 32'(corner_index) | 32'(corner_next_delay()) << 8, what);
endtask

task automatic read_done(logic [11:0] address, output logic [31:0] data,
                         output longint unsigned done_edge);
  bit slverr;
  apb.transfer(1'b0, address, '0, data, slverr, done_edge);
  $fwrite(scene_fd, "xread %0d %03h %08h %0d\n", done_edge, address, data, slverr);
endtask

// Every span value with the largest delay of the span, events at 8 D - 1, 8 D, time 0, the
// largest time and the raw limit, parity errors on early events, early drops on every lane
task automatic test_span_edges();
  int fwd_expected  [Lanes];
  int early_expected[Lanes];
  edge_limit = 64'd40_000;
  foreach (fwd_expected[lane]) begin
    fwd_expected[lane]   = 0;
    early_expected[lane] = 0;
  end
  write_reg(XC_IRQ_ENABLE, IrqAll);
  write_reg(XC_MON_CFG, mon_cfg_value(1, rng.below(256), rng.below(4)));

  for (int step = 0; step < 32; step++) begin
    int span = (step < 16) ? step : rng.below(16);
    int delay = span_mask(span);
    int limit = raw_limit(span);
    int samples;
    longint unsigned at;

    // Entry at the index holds the span's largest delay, with the bits above the span set
    put_entry(corner_index, (step % 2 == 0) ? 32'h3ff : (32'(rng.next()) | 32'(delay)));
    put_ctrl(1, 1, span, 0, 0);
    expect_reg(XC_CTRL, 32'hffff_ffff, ctrl_value(1, 1, span), "CTRL read back");
    check_sequence($sformatf("span %0d", span));

    at = edge_count + 64'(8);
    forced_strobes.push_back(at);
    corner_index = (corner_index + 1) % CODE_ENTRIES;

    // One event per lane in the first four cycles of the shot, the kind turning with the step
    for (int lane = 0; lane < Lanes; lane++) begin
      longint unsigned edge_index = at + 64'(lane % 4);
      int kind = (lane + step) % 8;
      int stamp;
      bit bad_parity = kind inside {4, 5};
      case (kind)
        0: stamp = 8 * delay;
        1, 4: stamp = (delay > 0) ? 8 * delay - 1 : 0;
        2, 5: stamp = 0;
        3: stamp = TIME_MAX;
        6: stamp = limit - 1;
        default: stamp = limit;
      endcase
      tdc.push(lane, edge_index, stamp, bad_parity);
      if (bad_parity) begin
        expect_out(edge_index + 3, lane, 1, stamp, !even_parity(stamp));
        fwd_expected[lane]++;
      end else if (stamp < 8 * delay) begin
        expect_out(edge_index + 3, lane, 0, 0, 0);
        early_expected[lane]++;
      end else begin
        expect_out(edge_index + 3, lane, 1, stamp - 8 * delay,
                   even_parity(stamp - 8 * delay));
        fwd_expected[lane]++;
      end
    end

    // Samples below the raw limit for the window's means
    samples = 100 + rng.below(60);
    for (int cycle = 0; cycle < samples; cycle++) begin
      int lane = rng.below(Lanes);
      int stamp = 8 * delay + rng.below(limit - 8 * delay);
      longint unsigned edge_index = at + 64'(6 + cycle);
      tdc.push(lane, edge_index, stamp, 1'b0);
      expect_out(edge_index + 3, lane, 1, stamp - 8 * delay, even_parity(stamp - 8 * delay));
      fwd_expected[lane]++;
    end
    while (!tdc.idle()) @(negedge clk);
    wait_edge(edge_count + 8);
    monitor_read();
    read_reg(MonMean, data_scratch);
  end

  // Counts of every lane, then the last window ended
  wait_edge(edge_count + 8);
  for (int lane = 0; lane < Lanes; lane++) begin
    expect_reg(12'(XC_FWD_BASE + 4 * lane), 32'hffff, 32'(fwd_expected[lane]), "forwarded count");
    expect_reg(12'(XC_EARLY_BASE + 4 * lane), 32'hffff, 32'(early_expected[lane]), "early count");
  end
  expect_reg(XC_SHOT_COUNT, 32'hffff, 32, "shot count");
  forced_strobes.push_back(edge_count + 10);
endtask

// The index wrapping under strobes on consecutive edges, SEQ_CLEAR with CODE_EN changes and
// STAT_CLEAR around a strobe's edge, and writes landing on strobes at full rate
task automatic test_seq_corners();
  int shots_before;
  logic [31:0] status;
  longint unsigned done_edge;
  edge_limit = 64'd60_000;
  for (int entry = 0; entry < CODE_ENTRIES; entry++) put_entry(entry, 32'(rng.next()));
  write_reg(XC_IRQ_ENABLE, IrqAll);
  write_reg(XC_MON_CFG, mon_cfg_value(3, 32, 8));
  put_ctrl(1, 1, 10, 1, 0);
  check_sequence("after SEQ_CLEAR");

  // Strobes on every edge past the last entry, every lane busy, every register read
  fill_rate = 1.0;
  parity_rate = 0.05;
  early_share = 0.2;
  boundary_share = 0.3;
  shots_before = shots_fired;
  start_laser(1, 1);
  read_all();
  for (int entry = 0; entry < CODE_ENTRIES; entry += 5) begin
    read_reg(12'(XC_TABLE_BASE + 4 * entry), data_scratch);
  end
  run_for(300, 0.1, 0.0);
  laser_on = 0;
  wait_edge(edge_count + 4);
  corner_index = (corner_index + shots_fired - shots_before) % CODE_ENTRIES;
  check_sequence("after the strobe burst");

  // SEQ_CLEAR one edge before a strobe, at it and after it, coding switched both ways, and at
  // the edge that counts the strobe together with STAT_CLEAR
  fill_rate = 0.2;
  for (int round = 0; round < 32; round++) begin
    bit code_before = round[0];
    bit code_after = round[1];
    int offset = int'(round[3:2]) - 1;
    bit stat = (offset == 2);
    int shots = 1 + rng.below(4);
    longint unsigned at;
    logic [31:0] ctrl;
    put_ctrl(code_before, 1, 10, 0, 0);
    if (round >= 16) begin
      for (int shot = 0; shot < shots; shot++) begin
        forced_strobes.push_back(edge_count + 64'(3 + 2 * shot));
      end
      wait_edge(edge_count + 12);
      if (code_before) read_index(corner_index);
    end
    at = edge_count + 64'(8 + rng.below(4));
    forced_strobes.push_back(at);
    ctrl = ctrl_value(code_after, 1, 10);
    ctrl[CTRL_SEQ_CLEAR] = 1'b1;
    ctrl[CTRL_STAT_CLEAR] = stat;
    aim_write(at + 64'(offset), XC_CTRL, ctrl);
    corner_code = code_after;
    corner_index = (offset == -1 && code_after) ? 1 : 0;
    wait_edge(at + 4);
    check_sequence($sformatf("SEQ_CLEAR at strobe %0d, CODE_EN %0d to %0d", offset, code_before,
                             code_after));
    if (stat) expect_reg(XC_SHOT_COUNT, 32'hffff, 0, "STAT_CLEAR with the strobe's count");
  end

  // Table and CTRL writes landing on strobes at full rate
  put_ctrl(1, 1, 10, 0, 0);
  fill_rate = 0.5;
  start_laser(1, 1);
  wait_edge(next_strobe + 2);
  for (int round = 0; round < 24; round++) begin
    int shown;
    longint unsigned at;
    read_done(XC_STATUS, status, done_edge);
    at = done_edge + 6;
    // Every edge from the read on carries a strobe, so the entry shown at edge e is known
    shown = (int'(status[7:0]) + int'(at - done_edge)) % CODE_ENTRIES;
    case (round % 3)
      0: begin
        logic [31:0] value = 32'(rng.next());
        aim_write(at, 12'(XC_TABLE_BASE + 4 * shown), value);
        corner_table[shown] = int'(value[DELAY_W-1:0]);
      end
      1: begin
        logic [31:0] value = 32'(rng.next());
        aim_write(at, 12'(XC_TABLE_BASE + 4 * ((shown + 1) % CODE_ENTRIES)), value);
        corner_table[(shown+1)%CODE_ENTRIES] = int'(value[DELAY_W-1:0]);
      end
      default: begin
        corner_span = rng.below(16);
        aim_write(at, XC_CTRL, ctrl_value(1, 1, corner_span));
      end
    endcase
    corner_index = (shown + 1) % CODE_ENTRIES;
    expect_port(corner_next_delay(), $sformatf("write at the strobe of edge %0d", at));
    run_for(rng.below(20), 0.0, 0.0);
  end

  // STAT_CLEAR and SEQ_CLEAR in one write while every edge counts
  fill_rate = 1.0;
  repeat (4) begin
    run_for(20 + rng.below(20), 0.2, 0.0);
    put_ctrl(1, 1, 10, 1, 1);
    read_all();
  end
  laser_on = 0;
  wait_edge(edge_count + 4);
endtask

// W1C of every IRQ bit one edge before, at and after the edge of its own event, IRQ_ENABLE
// changed with bits pending, configuration written around a window's end, the longest window.
// Even entries of the table are in set A and odd ones in set B at span 10, and every delay is at
// least 1 ns, so stamp 0 is early and stamps from 8,184 are forwarded.
localparam int IrqStamp = 8184 + 128;

// A window of two shots ended by the strobe of edge e. With both shots given one event in one bin
// it is flagged at K 0 and MIN 0; with one shot only, its minima stay 0.
task automatic irq_window(longint unsigned e, bit flagged);
  int lane = rng.below(Lanes);
  forced_strobes.push_back(e - 8);
  forced_strobes.push_back(e - 4);
  forced_strobes.push_back(e);
  aimed_events.push_back('{edge_index: e - 7, lane: lane, stamp: IrqStamp, after_delay: 0});
  if (flagged) begin
    aimed_events.push_back('{edge_index: e - 3, lane: (lane + 1) % Lanes, stamp: IrqStamp + 1,
                           after_delay: 0});
  end
endtask

// The open window abandoned, then MON_CFG and MON_EN for the next one
task automatic irq_restart(logic [31:0] mon_cfg);
  put_ctrl(1, 0, corner_span, 0, 0);
  write_reg(XC_MON_CFG, mon_cfg);
  put_ctrl(1, 1, corner_span, 0, 0);
endtask

task automatic test_irq_corners();
  longint unsigned at;
  logic [31:0] data;
  edge_limit = 64'd60_000;
  for (int entry = 0; entry < CODE_ENTRIES; entry++) begin
    put_entry(entry, 32'((entry % 2 == 0) ? 1 + rng.below(511) : 512 + rng.below(512)));
  end
  write_reg(XC_MON_CFG, mon_cfg_value(2, 0, 0));
  put_ctrl(1, 1, 10, 1, 0);
  at = edge_count + 6;
  forced_strobes.push_back(at);
  corner_index = 1;
  wait_edge(at + 8);

  // A window ends at meet - 13 and is latched at meet, an early drop is counted at meet. A window
  // of one shot is always undecided.
  for (int round = 0; round < 45; round++) begin
    int target = round % 3;
    int offset = (round / 3) % 3 - 1;
    int kind = rng.below(3);
    logic [4:0] set_bits = '0;
    logic [4:0] mask;
    logic [4:0] expected;
    logic [4:0] enable;
    longint unsigned meet;
    irq_restart(mon_cfg_value((kind == 2) ? 1 : 2, 0, 0));
    write_reg(XC_IRQ_STATUS, IrqAll);
    meet = edge_count + 30;
    if (target != 0) begin
      if (kind == 2) begin
        forced_strobes.push_back(meet - 17);
        forced_strobes.push_back(meet - 13);
        set_bits[IrqUndecided] = 1'b1;
      end else begin
        irq_window(meet - 13, kind == 1);
        set_bits[IRQ_INTERFERENCE] = (kind == 1);
      end
      set_bits[IRQ_WINDOW] = 1'b1;
    end
    if (target != 1) begin
      aimed_events.push_back('{edge_index: meet - 2, lane: rng.below(Lanes), stamp: 0,
                             after_delay: 0});
      set_bits[IRQ_EARLY] = 1'b1;
    end
    case (rng.below(3))
      0: mask = set_bits;
      1: mask = 5'h1f;
      default: mask = 5'(rng.below(32));
    endcase
    aim_write(meet + 64'(offset), XC_IRQ_STATUS, 32'(mask));
    expected = (offset == 1) ? set_bits & ~mask : set_bits;
    wait_edge(meet + 3);
    expect_reg(XC_IRQ_STATUS, IrqAll, 32'(expected),
               $sformatf("W1C %h at %0d of its events", mask, offset));

    // The line follows IRQ_ENABLE at once with the bits pending
    repeat (2) begin
      enable = 5'(rng.below(32));
      write_reg(XC_IRQ_ENABLE, 32'(enable));
      if (irq !== |(expected & enable)) begin
        report_error($sformatf("irq %b with status %h and enable %h at edge %0d", irq, expected,
                               enable, edge_count));
      end
    end
    write_reg(XC_IRQ_STATUS, 32'(expected));
    if (irq !== 1'b0) report_error($sformatf("irq still high at edge %0d", edge_count));
  end
  write_reg(XC_IRQ_ENABLE, IrqAll);
  write_reg(XC_IRQ_STATUS, IrqAll);

  // STAT_CLEAR one edge before a flagged window's latch, at it and after it
  for (int round = 0; round < 6; round++) begin
    int offset = round % 3 - 1;
    longint unsigned meet;
    irq_restart(mon_cfg_value(2, 0, 0));
    meet = edge_count + 30;
    irq_window(meet - 13, 1);
    aim_write(meet + 64'(offset), XC_CTRL,
              ctrl_value(1, 1, corner_span) | 32'h1 << CTRL_STAT_CLEAR);
    wait_edge(meet + 3);
    expect_reg(XC_MON_COUNT, 32'hffff_ffff, (offset < 0) ? 32'h0001_0001 : 0,
               $sformatf("MON_COUNT with STAT_CLEAR at %0d of the latch", offset));
    expect_reg(XC_IRQ_STATUS, 32'h13, 32'h3, "WINDOW and INTERFERENCE beside STAT_CLEAR");
    write_reg(XC_IRQ_STATUS, IrqAll);
  end

  // MIN, WINDOW, SPAN and MON_EN written at a strobe's edge and up to three edges on. The
  // monitor takes the strobe of edge s at s + 2 with the settings from before that edge, and an
  // event of edge s + 1 at s + 3.
  for (int round = 0; round < 48; round++) begin
    int kind = round % 4;
    int offset = (round / 4) % 4;
    int minimum = (round % 2) ? 0 : 12'hfff;
    logic [31:0] count;

    // A fresh window: two shots at the old settings, or one, or none
    if (corner_span != 10) put_ctrl(1, 1, 10, 0, 0);
    irq_restart(mon_cfg_value((kind == 0) ? 2 : 1, 0, minimum));
    if (kind == 3) put_ctrl(1, 0, corner_span, 0, 0);
    at = edge_count + 16;
    if (kind == 0) irq_window(at, 1);
    else begin
      forced_strobes.push_back(at - 6);
      forced_strobes.push_back(at);
    end
    case (kind)
      0: begin
        aim_write(at + 64'(offset), XC_MON_CFG, mon_cfg_value(2, 0, 12'hfff - minimum));
        if (offset <= 1) minimum = 12'hfff - minimum;
        wait_edge(at + 64'(MonLatchEdges) + 2);
        expect_reg(XC_STATUS, 32'h1 << StatusFlag, 32'(minimum == 0) << StatusFlag,
                   $sformatf("flag with MIN written at %0d of the window's end", offset));
      end
      1: begin
        // The window opened at edge at takes WINDOW 2 when it is written before at + 2
        aim_write(at + 64'(offset), XC_MON_CFG, mon_cfg_value(2, 0, minimum));
        wait_edge(at + 64'(MonLatchEdges) + 2);
        read_reg(XC_MON_COUNT, count);
        forced_strobes.push_back(edge_count + 4);
        wait_edge(edge_count + 64'(MonLatchEdges) + 8);
        expect_reg(XC_MON_COUNT, 32'hffff, count + ((offset <= 1) ? 0 : 1),
                   $sformatf("windows ended with WINDOW written at %0d of the window's end",
                             offset));
      end
      2: begin
        // One event of the next edge between the bin limits of the two spans
        int old_span = corner_span;
        int low;
        int high;
        int stamp;
        int in_force;
        logic [31:0] total_a;
        logic [31:0] total_b;
        corner_span = rng.below(10);
        low = 128 * nbins_of((old_span < corner_span) ? old_span : corner_span);
        high = 128 * nbins_of((old_span < corner_span) ? corner_span : old_span);
        stamp = (low == high) ? low - 1 + rng.below(2) : low + rng.below(high - low);
        in_force = (offset <= 2) ? corner_span : old_span;
        aimed_events.push_back('{edge_index: at + 1, lane: rng.below(Lanes), stamp: stamp,
                               after_delay: 0});
        aim_write(at + 64'(offset), XC_CTRL, ctrl_value(1, 1, corner_span));
        wait_edge(at + 8);
        read_reg(MonMean, data);
        read_reg(MonPeak, data);
        at = edge_count + 4;
        forced_strobes.push_back(at);
        wait_edge(at + 64'(MonLatchEdges) + 2);
        read_reg(MonTotalA, total_a);
        read_reg(MonTotalB, total_b);
        if (total_a + total_b != 32'(stamp < 128 * nbins_of(in_force))) begin
          report_error($sformatf("bin limit with SPAN written at %0d of the strobe: totals %0d %0d",
                                 offset, total_a, total_b));
        end
      end
      default: begin
        aim_write(at + 64'(offset), XC_CTRL, ctrl_value(1, 1, corner_span));
        wait_edge(at + 4);
        read_reg(XC_MON_COUNT, count);
        expect_reg(XC_STATUS, 32'h1 << 20, 32'(offset <= 1) << 20,
                   $sformatf("window opened with MON_EN written at %0d of the strobe", offset));
        at = edge_count + 4;
        forced_strobes.push_back(at);
        wait_edge(at + 64'(MonLatchEdges) + 2);
        expect_reg(XC_MON_COUNT, 32'hffff, count + ((offset <= 1) ? 1 : 0),
                   $sformatf("windows ended with MON_EN written at %0d of the strobe", offset));
      end
    endcase
  end

  // WINDOW_OPEN from edge s + 2 of the opening strobe, FLAG from s + 13 of the ending one, and
  // MIN compared strictly: one event in one bin of each set gives EXCESS 1
  put_ctrl(1, 1, 10, 0, 0);
  for (int round = 0; round < 12; round++) begin
    int minimum = round % 2;
    irq_restart(mon_cfg_value(2, 16 * rng.below(16), minimum));
    at = edge_count + 20;
    irq_window(at, 1);
    wait_edge(at - 8 + 64'(round % 2));
    expect_reg(XC_STATUS, 32'h1 << 20, 32'(round % 2) << 20, "WINDOW_OPEN around s + 2");
    aim_read(at + 64'(MonLatchEdges + (round / 6) % 2), XC_STATUS);
    wait_edge(at + 64'(MonLatchEdges) + 4);
    expect_reg(MonMean, 32'hffff_ffff, 32'h0001_0000, "MEAN 0 and EXCESS 1 of one event a set");
    expect_reg(XC_STATUS, 32'h3 << StatusFlag, 32'(1 > minimum) << StatusFlag,
               $sformatf("flag with MIN %0d", minimum));
  end

  // The longest window: 255 shots, one ends it, with the largest K
  write_reg(XC_MON_CFG, mon_cfg_value(255, 255, 0));
  put_ctrl(1, 0, 10, 0, 0);
  put_ctrl(1, 1, 10, 0, 0);
  fill_rate = 0.3;
  early_share = 0.1;
  read_reg(XC_MON_COUNT, data);
  at = edge_count + 4;
  for (int shot = 0; shot < 255; shot++) forced_strobes.push_back(at + 64'(3 * shot));
  wait_edge(at + 64'(3 * 255 + MonLatchEdges + 2));
  expect_reg(XC_MON_COUNT, 32'hffff, data, "windows ended after 255 shots of a 255-shot window");
  at = edge_count + 4;
  forced_strobes.push_back(at);
  wait_edge(at + 64'(MonLatchEdges) + 2);
  expect_reg(XC_MON_COUNT, 32'hffff, data + 1, "windows ended after shot 256");
  monitor_read();
  read_reg(MonShots, data);
  fill_rate = 0.0;
endtask

// Every saturating counter reaches 65,535 at its own edge, known ahead, and meets a W1C of
// SATURATION there: SHOT_COUNT, FWD_COUNT, EARLY_COUNT, windows ended, windows flagged
longint unsigned count_from[5];
int count_step[5];

// Increments at edges up to edge_index: the k-th comes at count_from + k x step
function automatic int count_after(int source, longint unsigned edge_index);
  longint unsigned steps;
  if (edge_index <= count_from[source]) return 0;
  steps = (edge_index - count_from[source]) / 64'(count_step[source]);
  return (steps > 64'(XC_CNT_MAX)) ? int'(XC_CNT_MAX) : int'(steps);
endfunction

task automatic test_saturate_all();
  int fwd_lane = rng.below(Lanes);
  int early_lane = (fwd_lane + 1 + rng.below(Lanes - 1)) % Lanes;
  int limit = 128 * MonBinCount;
  longint unsigned start;
  longint unsigned stop;
  longint unsigned mon_write;
  longint unsigned sample_first;
  logic [11:0] counter[5];
  logic [31:0] value;
  edge_limit = 64'd160_000;

  // Even entries 1 to 511 (set A at span 10), odd entries 512 to 1,023 (set B): stamp 0 is always
  // early, stamps from 8,184 always forwarded
  for (int entry = 0; entry < CODE_ENTRIES; entry++) begin
    put_entry(entry, 32'((entry % 2 == 0) ? 1 + rng.below(511) : 512 + rng.below(512)));
  end
  write_reg(XC_MON_CFG, mon_cfg_value(2, 0, 0));
  write_reg(XC_IRQ_ENABLE, 32'h1 << IRQ_SATURATION);
  put_ctrl(1, 0, 10, 1, 0);

  // A strobe on every edge from start, one shot of each set in every window of two. With MON_EN
  // written at edge w, the strobe of w - 1 opens the first window, and window k ends at
  // w - 1 + 2k and is latched at w + 12 + 2k. The forwarded lane stays past the monitor's bins
  // until sample_first, the first shot of window 41, and from there on gives every shot one event
  // in bin 64, so those windows are flagged. Early events (bin 0) start after the first strobe,
  // since the delay is 0 before it.
  start = edge_count + 20;
  mon_write = start + 40;
  sample_first = mon_write - 1 + 2 * 40;
  stop = start + 131_400;
  counter = '{XC_SHOT_COUNT, 12'(XC_FWD_BASE + 4 * fwd_lane), 12'(XC_EARLY_BASE + 4 * early_lane),
              XC_MON_COUNT, XC_MON_COUNT};

  // The event or strobe of edge first + k - 1 is count k from edge first + k + 1
  count_from = '{start + 1, start + 81, start + 161, mon_write + 12, sample_first + 13};
  count_step = '{1, 1, 1, 2, 2};
  for (longint unsigned edge_index = start + 80; edge_index < stop; edge_index++) begin
    int stamp = (edge_index < sample_first) ? limit + rng.below(TIME_MAX + 1 - limit) :
        8192 + rng.below(128);
    tdc.push(fwd_lane, edge_index, stamp, 1'b0);
  end
  for (longint unsigned edge_index = start + 160; edge_index < stop; edge_index++) begin
    tdc.push(early_lane, edge_index, 0, 1'b0);
  end
  period_min  = 1;
  period_max  = 1;
  next_strobe = start;
  laser_on    = 1;
  aim_write(mon_write, XC_CTRL, ctrl_value(1, 1, 10));

  for (int source = 0; source < 5; source++) begin
    longint unsigned full = count_from[source] + 64'(count_step[source]) * 64'(XC_CNT_MAX);
    wait_edge(full - 9);
    expect_reg(XC_IRQ_STATUS, 32'h1 << IRQ_SATURATION, 0, "SATURATION before the count is full");

    // A read that ends at edge e returns the counts after edge e - 1
    wait_edge(full - 6);
    value = (counter[source] == XC_MON_COUNT) ?
        32'(count_after(3, full - 5)) | 32'(count_after(4, full - 5)) << 16 :
        32'(count_after(source, full - 5));
    expect_reg(counter[source], 32'hffff_ffff, value, "count four edges before full");
    aim_write(full, XC_IRQ_STATUS, 32'h1 << IRQ_SATURATION);
    expect_reg(XC_IRQ_STATUS, 32'h1 << IRQ_SATURATION, 32'h1 << IRQ_SATURATION,
               $sformatf("SATURATION of %03h with a W1C at the same edge", counter[source]));
    value = (counter[source] == XC_MON_COUNT) ?
        32'(count_after(3, full + 5)) | 32'(count_after(4, full + 5)) << 16 : 32'hffff;
    expect_reg(counter[source], 32'hffff_ffff, value, "full count");
    write_reg(XC_IRQ_STATUS, 32'h1 << IRQ_SATURATION);
    if (irq !== 1'b0) report_error($sformatf("irq high after the W1C at edge %0d", edge_count));
    expect_reg(XC_IRQ_STATUS, 32'h1 << IRQ_SATURATION, 0, "SATURATION cleared");
  end

  // Full counters stay full and do not set SATURATION again
  run_for(100, 0.0, 0.0);
  expect_reg(XC_IRQ_STATUS, 32'h1 << IRQ_SATURATION, 0, "SATURATION with the counters held full");
  foreach (counter[source]) expect_reg(counter[source], 32'hffff_ffff,
                                       (counter[source] == XC_MON_COUNT) ? '1 : 32'hffff, "held");
  put_ctrl(1, 1, 10, 0, 1);
  run_for(40, 0.0, 0.0);
  read_all();
  laser_on = 0;
endtask

// Strobes and events at both ends of a reset of kl_xcorr in mid-traffic, an access whose setup
// phase is at the first edge out of reset, and every register and entry back at its reset value
task automatic test_reset_edges();
  int holds[4] = '{1, 2, 3, 6};
  edge_limit = 64'd50_000;
  for (int round = 0; round < 8; round++) begin
    int hold = holds[round % 4];
    bit strobes_after = (round < 4);
    int base = rng.below(Lanes);
    int fwd_expected[Lanes];
    longint unsigned first;
    longint unsigned last;
    longint unsigned ready;
    longint unsigned done_edge;
    longint unsigned points[8];
    logic slverr;

    // Traffic at full settings
    load_table(0, 32);
    write_reg(XC_IRQ_ENABLE, IrqAll);
    write_reg(XC_MON_CFG, mon_cfg_value(1 + rng.below(3), 32, 0));
    write_reg(XC_CTRL, ctrl_value(1, 1, 8));
    fill_rate = 0.6;
    parity_rate = 0.05;
    early_share = 0.2;
    boundary_share = 0.2;
    start_laser(3, 20);
    run_for(150 + rng.below(100), 0.1, 0.0);
    laser_on = 0;

    first = edge_count + 12;
    last  = first + 64'(hold - 1);
    ready = last + 1;
    foreach (fwd_expected[lane]) fwd_expected[lane] = 0;

    // Events at the three edges before the reset, in it, and at the two after it. The delay
    // is 0 from the reset on.
    points = '{first - 3, first - 2, first - 1, first, last, ready, ready + 1, ready + 2};
    foreach (points[index]) begin
      int lane = (base + index) % Lanes;
      aimed_events.push_back('{edge_index: points[index], lane: lane, stamp: 100 + index,
                             after_delay: index < 5});
      if (index >= 5) begin
        expect_out(points[index] + 3, lane, 1, 100 + index, even_parity(100 + index));
        fwd_expected[lane]++;
      end
    end
    expect_out(first, base, 1, 100, even_parity(100));
    forced_strobes.push_back(first - 64'(1 + round % 3));
    forced_strobes.push_back(last);
    if (strobes_after) begin
      forced_strobes.push_back(ready);
      forced_strobes.push_back(ready + 1);
      forced_strobes.push_back(ready + 2);
    end

    wait_edge(first);
    rst_n = 1'b0;
    $fwrite(scene_fd, "xreset %0d %0d\n", first, last);
    wait_edge(last);
    fill_rate = 0.0;
    wait_edge(ready);
    rst_n = 1'b1;

    // Setup phase at the first edge out of reset: coding on, which the strobe of that access
    // phase must not step
    apb_bus.psel = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = 1'b1;
    apb_bus.paddr = XC_CTRL;
    apb_bus.pwdata = ctrl_value(1, 0, 10);
    apb_bus.pstrb = 4'hf;
    apb_bus.pprot = '0;
    @(negedge clk);
    apb_bus.penable = 1'b1;
    done_edge = edge_count;
    @(posedge clk);
    if (apb_bus.pready !== 1'b1) report_error("pready low for a setup phase at the first edge");
    slverr = apb_bus.pslverr;
    @(negedge clk);
    apb.idle();
    $fwrite(scene_fd, "xapb %0d %03h %08h f %0d\n", done_edge, XC_CTRL, ctrl_value(1, 0, 10),
            slverr);
    if (done_edge != ready + 1) $fatal(1, "first access ended at edge %0d", done_edge);

    // Strobes of ready and ready + 1 saw CODE_EN at 0, that of ready + 2 stepped the index
    wait_edge(ready + 8);
    expect_reg(XC_STATUS, 32'hffff_ffff, 32'(strobes_after), "STATUS after the reset");
    expect_reg(XC_CTRL, 32'hffff_ffff, ctrl_value(1, 0, 10), "CTRL after the reset");
    expect_reg(XC_IRQ_STATUS, 32'hffff_ffff, 0, "IRQ_STATUS after the reset");
    expect_reg(XC_IRQ_ENABLE, 32'hffff_ffff, 0, "IRQ_ENABLE after the reset");
    expect_reg(XC_MON_CFG, 32'hffff_ffff, MonCfgReset, "MON_CFG after the reset");
    expect_reg(XC_SHOT_COUNT, 32'hffff_ffff, strobes_after ? 3 : 0, "SHOT_COUNT after the reset");
    for (int offset = 'h18; offset <= 'h30; offset += 4) begin
      if (offset == 'h1c) continue;
      expect_reg(12'(offset), 32'hffff_ffff, 0, "monitor register after the reset");
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      expect_reg(12'(XC_FWD_BASE + 4 * lane), 32'hffff_ffff, 32'(fwd_expected[lane]),
                 "forwarded count after the reset");
      expect_reg(12'(XC_EARLY_BASE + 4 * lane), 32'hffff_ffff, 0, "early count after the reset");
    end
    for (int entry = (round == 0) ? 0 : rng.below(8); entry < CODE_ENTRIES;
         entry += (round == 0) ? 1 : 8) begin
      expect_reg(12'(XC_TABLE_BASE + 4 * entry), 32'hffff_ffff, 0, "table entry after the reset");
    end

    // With no strobe since the reset the delay is still 0, whatever the port shows
    if (!strobes_after) begin
      longint unsigned at = edge_count + 8;
      put_entry(0, 32'(1 + rng.below(1023)));
      expect_port(corner_table[0], "entry 0 with coding on");
      for (int index = 0; index < 4; index++) begin
        int lane = (base + index) % Lanes;
        int stamp = rng.below(8 * corner_table[0]);
        tdc.push(lane, at + 64'(index), stamp, 1'b0);
        expect_out(at + 64'(index) + 3, lane, 1, stamp, even_parity(stamp));
      end
      forced_strobes.push_back(at + 8);
      wait_edge(at + 20);
    end
  end
endtask

// Accesses whose access phase waits through the end of a reset of one to four edges, set up at
// any edge of the reset: reads of a register whose reset value is not 0 and of unmapped offsets,
// refused writes of every kind and an accepted CTRL write
function automatic logic [11:0] unmapped_address();
  case (rng.below(4))
    0: return 12'h01c;
    1: return 12'(12'h034 + 4 * rng.below(51));
    2: return 12'(12'h180 + 4 * rng.below(160));
    default: return 12'(12'h800 + 4 * rng.below(512));
  endcase
endfunction

function automatic logic [11:0] read_only_address();
  logic [11:0] picks[8] = '{
      XC_STATUS,
      XC_SHOT_COUNT,
      XC_MON_COUNT,
      MonPeak,
      MonMean,
      MonTotalB,
      MonShots,
      XC_FWD_BASE
  };
  logic [11:0] address = picks[rng.below(8)];
  if (address == XC_FWD_BASE) address += 12'(4 * rng.below(2 * Lanes));
  return address;
endfunction

task automatic test_reset_access();
  edge_limit = 64'd40_000;
  fill_rate = 0.3;
  parity_rate = 0.02;
  early_share = 0.1;
  echo_chance = 0.5;
  start_laser(5, 40);

  for (int round = 0; round < 24; round++) begin
    int kind = round % 6;
    int hold = 1 + (round / 6) % 4;
    bit write = kind >= 2;
    logic [11:0] address;
    logic [31:0] data = 32'(rng.next());
    logic [3:0] strobe = 4'hf;
    bit error_expected = 1'b1;
    logic [31:0] read_expected = '0;
    logic [31:0] ctrl_after = '0;
    longint unsigned first;
    longint unsigned last;
    longint unsigned setup;
    longint unsigned done_edge;

    // State that the reset must clear
    load_table(0, 8);
    write_reg(XC_IRQ_ENABLE, IrqAll);
    write_reg(XC_MON_CFG, mon_cfg_value(1 + rng.below(3), 32, 0));
    write_reg(XC_CTRL, ctrl_value(1, 1, 8));
    run_for(100 + rng.below(100), 0.1, 0.0);

    case (kind)
      0: begin
        address = XC_MON_CFG;
        read_expected = MonCfgReset;
        error_expected = 1'b0;
      end
      1: address = unmapped_address();
      2: address = read_only_address();
      3: begin
        address = XC_CTRL;
        strobe = 4'(rng.below(15));
      end
      4: begin
        address = XC_CTRL;
        data = ctrl_value(1, rng.chance(0.5), rng.below(16));
        ctrl_after = data;
        error_expected = 1'b0;
      end
      default: address = unmapped_address();
    endcase
    if (!write) strobe = 4'h0;

    // Setup phase at any edge of the reset, access phase up to the edge after its end
    @(negedge clk);
    first = edge_count;
    last  = first + 64'(hold - 1);
    setup = first + 64'(rng.below(hold));
    rst_n = 1'b0;
    $fwrite(scene_fd, "xreset %0d %0d\n", first, last);
    wait_edge(setup);
    apb_bus.psel = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = write;
    apb_bus.paddr = address;
    apb_bus.pwdata = write ? data : '0;
    apb_bus.pstrb = strobe;
    apb_bus.pprot = 3'(rng.below(8));
    @(negedge clk);
    apb_bus.penable = 1'b1;
    wait_edge(last + 1);
    rst_n = 1'b1;
    @(posedge clk);
    if (apb_bus.pready !== 1'b0) report_error($sformatf("pready high at edge %0d", last + 1));

    @(negedge clk);
    done_edge = edge_count;
    @(posedge clk);
    if (apb_bus.pready !== 1'b1) report_error($sformatf("pready low at edge %0d", done_edge));
    if (write) begin
      $fwrite(scene_fd, "xapb %0d %03h %08h %01h %0d\n", done_edge, address, data, strobe,
              apb_bus.pslverr);
    end else begin
      $fwrite(scene_fd, "xread %0d %03h %08h %0d\n", done_edge, address, apb_bus.prdata,
              apb_bus.pslverr);
    end
    if (apb_bus.pslverr !== error_expected || (!write && apb_bus.prdata !== read_expected)) begin
      report_error($sformatf(
                   "%s of %03h across a %0d-edge reset: pslverr %b data %08h, expected %b %08h",
                   write ? "write" : "read", address, hold, apb_bus.pslverr, apb_bus.prdata,
                   error_expected, read_expected));
    end
    @(negedge clk);
    apb.idle();

    expect_reg(XC_CTRL, 32'hffff_ffff, ctrl_after, "CTRL after the access across the reset");
    expect_reg(XC_MON_CFG, 32'hffff_ffff, MonCfgReset,
               "MON_CFG after the access across the reset");
  end
endtask
