// Tests of the correlator testbench

bit code_on = 0;
int span_now = 8;
logic [31:0] data_scratch;

task automatic setup_coding(int span, bit mon_en);
  load_table(0, CODE_ENTRIES);
  write_reg(XC_IRQ_ENABLE, IrqAll);
  write_reg(XC_CTRL, ctrl_value(1, mon_en, span));
  code_on  = 1;
  span_now = span;
  new_targets(span);
endtask

function automatic logic [31:0] mon_cfg_value(int window, int k, int minimum);
  return {4'h0, 12'(minimum), 8'(k), 8'(window)};
endfunction

task automatic read_index(output int index);
  logic [31:0] status;
  read_reg(XC_STATUS, status);
  index = int'(status[7:0]);
endtask

task automatic monitor_read();
  logic [11:0] picks[8] = '{
      XC_STATUS,
      XC_IRQ_STATUS,
      XC_MON_COUNT,
      MonPeak,
      MonMean,
      MonTotalA,
      MonTotalB,
      MonShots
  };
  logic [31:0] data;
  read_reg(picks[rng.below(8)], data);
endtask

// Random events on every lane, random strobes, random register traffic
task automatic test_random();
  edge_limit = 64'd60_000;
  setup_coding(rng.below(16), 1);
  write_reg(XC_MON_CFG, random_mon_cfg(6));
  fill_rate = 0.5 + 0.5 * rng.uniform();
  parity_rate = 0.03;
  early_share = 0.15;
  boundary_share = 0.15;
  echo_chance = 0.5;
  interferer_chance = 0.2;
  background_count = 1;
  skip_chance = 0.05;
  repeat_chance = 0.03;
  id_error_chance = 0.03;
  lost_chance = 0.02;
  start_laser(1, 300);
  repeat (3) begin
    period_min = 1;
    period_max = 300;
    run_for(5000, 0.15, 0.05);
    period_max = 1;
    run_for(300, 0.2, 0.05);
    period_min = 20;
    period_max = 120;
    run_for(5000, 0.15, 0.05);
  end
endtask

// Strobes in every cycle and at short random spacing, events on every lane in every cycle
task automatic test_strobe_rate();
  edge_limit = 64'd40_000;
  setup_coding(8 + rng.below(3), 1);
  write_reg(XC_MON_CFG, mon_cfg_value(3, 32, 8));
  fill_rate = 1.0;
  parity_rate = 0.02;
  early_share = 0.2;
  boundary_share = 0.2;
  repeat (8) begin
    start_laser(1, 1);
    run_for(400, 0.1, 0.0);
    start_laser(1, 12);
    run_for(1500, 0.1, 0.02);
  end
endtask

// Coding switched, SEQ_CLEAR, span and table writes at a strobe's edge and between strobes
task automatic test_code_switch();
  edge_limit = 64'd40_000;
  setup_coding(8, 1);
  echo_chance = 0.9;
  background_count = 1;
  fill_rate = 0.1;
  parity_rate = 0.01;
  boundary_share = 0.3;
  period_min = 60;
  period_max = 90;
  for (int round = 0; round < 64; round++) begin
    int action = round % 8;
    int index;
    longint unsigned at;
    logic [31:0] ctrl;
    bit at_strobe = action inside {0, 2, 4, 5, 7};
    read_index(index);
    at = edge_count + 64'(8 + rng.below(6));
    if (at_strobe) forced_strobes.push_back(at);
    else begin
      forced_strobes.push_back(at + 3);
      forced_strobes.push_back(at + 9);
    end
    case (action)
      0, 1: begin
        code_on = !code_on;
        aim_write(at, XC_CTRL, ctrl_value(code_on, 1, span_now));
      end
      2, 3: begin
        ctrl = ctrl_value(code_on, 1, span_now);
        ctrl[CTRL_SEQ_CLEAR] = 1'b1;
        aim_write(at, XC_CTRL, ctrl);
      end
      4, 6: aim_write(at, 12'(XC_TABLE_BASE + 4 * index), 32'(rng.below(1024)));
      5: aim_write(at, 12'(XC_TABLE_BASE + 4 * ((index + 1) % CODE_ENTRIES)), 32'(rng.below(1024)));
      default: begin
        span_now = rng.below(16);
        aim_write(at, XC_CTRL, ctrl_value(code_on, 1, span_now));
      end
    endcase
    run_for(60 + rng.below(60), 0.05, 0.0);
  end
endtask

// Writes with the laser stopped are never refused, and the laser restarts with the new code
task automatic test_laser_stop();
  int index;
  logic [31:0] ctrl;
  edge_limit = 64'd40_000;
  setup_coding(8, 1);
  echo_chance = 0.8;
  background_count = 1;
  fill_rate = 0.2;
  parity_rate = 0.01;
  early_share = 0.1;
  start_laser(40, 80);
  run_for(1500, 0.1, 0.0);
  repeat (3) begin
    laser_on = 0;
    run_for(200, 0.05, 0.0);
    write_reg(XC_CTRL, ctrl_value(0, 1, 8));
    read_index(index);
    load_table(rng.below(CODE_ENTRIES), 8);
    read_index(index);
    write_reg(12'(XC_TABLE_BASE + 4 * index), 32'(rng.below(1024)));
    write_reg(XC_CTRL, ctrl_value(1, 1, 1 + rng.below(10)));
    read_index(index);
    write_reg(12'(XC_TABLE_BASE + 4 * index), 32'(rng.below(1024)));
    ctrl = ctrl_value(1, 1, 8);
    ctrl[CTRL_SEQ_CLEAR] = 1'b1;
    write_reg(XC_CTRL, ctrl);
    write_reg(XC_TABLE_BASE, 32'(rng.below(1024)));
    read_index(index);
    start_laser(40, 80);
    run_for(1500, 0.1, 0.02);
  end
endtask

// Skipped, repeated and wrong shot IDs, and strobes lost before kl_xcorr
task automatic test_shot_ids();
  edge_limit = 64'd40_000;
  setup_coding(8, 0);
  echo_chance = 1.0;
  background_count = 1;
  parity_rate = 0.02;
  skip_chance = 0.1;
  repeat_chance = 0.1;
  id_error_chance = 0.05;
  lost_chance = 0.08;
  start_laser(60, 100);
  run_for(12000, 0.05, 0.0);
endtask

// FWD_COUNT of one lane saturates, then a clear meets the strobe that would take SHOT_COUNT to
// its maximum
task automatic test_saturate();
  longint unsigned full;
  longint unsigned shots_full;
  logic [11:0] fwd_address;
  edge_limit = 64'd80_000;
  write_reg(XC_IRQ_ENABLE, 32'h1 << IRQ_SATURATION);
  write_reg(XC_CTRL, ctrl_value(0, 0, 8));
  fill_rate = 0.01;
  sat_lane = rng.below(Lanes);
  fwd_address = 12'(XC_FWD_BASE + 4 * sat_lane);
  while (sat_first == 0) @(negedge clk);

  // The lane's event of edge sat_first + k is counted at sat_first + k + 2, and so is a strobe
  full = sat_first + 64'(XC_CNT_MAX) + 1;
  wait_edge(sat_first + 40);
  start_laser(1, 1);
  shots_full = next_strobe + 64'(XC_CNT_MAX) + 1;
  wait_edge(full - 100);
  run_for(80, 0.3, 0.0);
  aim_read(full, fwd_address);
  aim_read(full + 3, fwd_address);
  aim_read(full + 6, XC_IRQ_STATUS);
  write_reg(XC_IRQ_STATUS, 32'hf);
  aim_read(shots_full - 3, XC_SHOT_COUNT);
  aim_write(shots_full, XC_CTRL, 32'h1 << CTRL_STAT_CLEAR);
  read_reg(XC_SHOT_COUNT, data_scratch);
  read_reg(XC_IRQ_STATUS, data_scratch);
  read_reg(fwd_address, data_scratch);
  run_for(100, 0.3, 0.0);
  sat_lane = -1;
endtask

// Each block of 16 entries holds eight delays from each half of the span, so that every window
// of 16 shots opened at a block's first entry is decided
task automatic balanced_table(int span);
  int half = 1 << (span - 1);
  for (int base = 0; base < CODE_ENTRIES; base += 16) begin
    int upper[16];
    foreach (upper[slot]) upper[slot] = slot % 2;
    for (int slot = 15; slot > 0; slot--) begin
      int pick = rng.below(slot + 1);
      int held = upper[slot];
      upper[slot] = upper[pick];
      upper[pick] = held;
    end
    foreach (upper[slot]) begin
      int delay = rng.below(half) + upper[slot] * half;
      write_reg(12'(XC_TABLE_BASE + 4 * (base + slot)),
                32'(delay | rng.below(1 << (DELAY_W - span)) << span));
    end
  end
endtask

// Windows of 16 shots, every one decided. An uncoded pulsed source locked to the shots comes back
// within one 16 ns bin, or two when it straddles a boundary, and every window holding it is
// flagged. Our echoes hop with the code and no window without the source is flagged.
task automatic monitor_scene(bit interferer, int windows);
  logic [31:0] count;
  logic [31:0] status;
  edge_limit = 64'((windows + 1) * 16 * 140 + 10_000);
  balanced_table(8);
  write_reg(XC_IRQ_ENABLE, IrqAll);
  write_reg(XC_MON_CFG, mon_cfg_value(16, 64, 16));
  write_reg(XC_CTRL, ctrl_value(1, 1, 8));
  code_on  = 1;
  span_now = 8;
  new_targets(8);
  echo_chance = 0.8;
  interferer_chance = interferer ? 0.6 : 0.0;
  interferer_stamp = 128 * (32 + rng.below(100)) + 8 * rng.below(16);
  interferer_width = 128;
  background_count = 1;
  parity_rate = 0.01;
  start_laser(100, 130);
  run_for((windows + 1) * 16 * 115, 0.03, 0.0);
  laser_on = 0;
  wait_edge(edge_count + 64'(140 + MonLatchEdges));
  read_reg(XC_MON_COUNT, count);
  read_reg(XC_IRQ_STATUS, status);
  $display("kl_xc_tb: %0d windows ended, %0d flagged", count[15:0], count[31:16]);
  if (count[15:0] < 16'(windows - 1)) report_error("fewer windows ended than planned");
  if (status[IrqUndecided]) report_error("a window of a balanced table was undecided");
  if (interferer && count[31:16] != count[15:0]) begin
    report_error("a window with the uncoded source was not flagged");
  end
  if (!interferer && count[31:16] != 0) report_error("a window flagged with no interferer");
endtask

task automatic test_mon_flag();
  monitor_scene(1, 8);
endtask

task automatic test_mon_noflag();
  monitor_scene(0, 8);
endtask

// Window length changes, MON_EN cleared in a window, WINDOW 0, latches read at s + 5 to s + 7
task automatic test_mon_window();
  logic [31:0] ctrl;
  longint unsigned at;
  edge_limit = 64'd40_000;
  setup_coding(9, 1);
  write_reg(XC_MON_CFG, mon_cfg_value(2, 32, 4));
  echo_chance = 0.5;
  background_count = 1;
  parity_rate = 0.01;
  start_laser(8, 30);

  // Every lane valid in bursts, with reads of the monitor's registers
  for (int round = 0; round < 12; round++) begin
    fill_rate = (round % 2 == 0) ? 1.0 : 0.0;
    repeat (40) begin
      if (rng.chance(0.5)) monitor_read();
      else @(negedge clk);
    end
    if (rng.chance(0.5)) write_reg(XC_MON_CFG, random_mon_cfg(5));
  end
  fill_rate = 0.3;

  // MON_EN cleared in a window, at a strobe's edge and just after one, then set again
  for (int round = 0; round < 9; round++) begin
    laser_on = 0;
    at = edge_count + 64'(10 + rng.below(4));
    forced_strobes.push_back(at - 64'(round % 3));
    ctrl = ctrl_value(1, 0, 9);
    aim_write(at, XC_CTRL, ctrl);
    monitor_read();
    ctrl[CTRL_MON_EN] = 1'b1;
    write_reg(XC_CTRL, ctrl);
    start_laser(8, 30);
    run_for(100 + rng.below(100), 0.2, 0.0);
  end

  // Latches around the window's end, one strobe a window
  write_reg(XC_MON_CFG, mon_cfg_value(1, 32, 0));
  laser_on = 0;
  for (int round = 0; round < 12; round++) begin
    at = edge_count + 64'(20);
    forced_strobes.push_back(at);
    aim_read(at + 64'(MonLatchEdges - 1 + round % 3), (round % 2 == 0) ? XC_MON_COUNT : MonTotalA);
    wait_edge(at + 30);
  end

  // Events in the last bin below NBINS and in the first bin from it, at span 9 (NBINS 160), on
  // quiet lanes. Parity errors and early events count like any other.
  fill_rate = 0.0;
  echo_chance = 0.0;
  background_count = 0;
  for (int round = 0; round < 8; round++) begin
    int nbins = 160;
    int stamps[4] = '{
        128 * nbins - 1,
        128 * nbins,
        128 * (nbins - 1) + rng.below(128),
        128 * nbins + rng.below(TIME_MAX + 1 - 128 * nbins)
    };
    logic [31:0] total_a;
    logic [31:0] total_b;
    at = edge_count + 64'(10);
    forced_strobes.push_back(at);
    for (int index = 0; index < 4; index++) begin
      tdc.push(rng.below(Lanes), at + 64'(2 * index + 1), stamps[index], rng.chance(0.3));
    end
    forced_strobes.push_back(at + 12);
    wait_edge(at + 12 + 64'(MonLatchEdges) + 1);
    read_reg(MonTotalA, total_a);
    read_reg(MonTotalB, total_b);
    if (total_a + total_b != 2) begin
      report_error($sformatf("events at the bin limit: totals %0d and %0d, expected 2 in all",
                             total_a, total_b));
    end
  end
  fill_rate = 0.3;
  echo_chance = 0.5;
  background_count = 1;

  // WINDOW 0 acts as 1, and a length written in a window applies from the next one
  write_reg(XC_MON_CFG, mon_cfg_value(0, 16, 2));
  start_laser(5, 20);
  run_for(600, 0.3, 0.0);
  write_reg(XC_MON_CFG, mon_cfg_value(3, 16, 2));
  run_for(600, 0.3, 0.0);
endtask

// Unmapped, read-only, partial-strobe and unaligned accesses, and collisions at one edge
task automatic test_regs();
  logic [31:0] data;
  longint unsigned at;
  edge_limit = 64'd40_000;
  for (int entry = 0; entry < CODE_ENTRIES; entry++) begin
    write_reg(12'(XC_TABLE_BASE + 4 * entry), 32'(rng.below(1024)) | 32'h1);
  end
  write_reg(XC_CTRL, ctrl_value(1, 1, 8));
  code_on = 1;
  write_reg(XC_MON_CFG, mon_cfg_value(4, 32, 4));
  fill_rate   = 0.3;
  parity_rate = 0.02;
  early_share = 0.1;
  echo_chance = 0.5;
  start_laser(20, 60);

  // Every offset below the table, a sample of the rest, and unaligned addresses
  for (int offset = 0; offset < 'h200; offset += 4) read_reg(12'(offset), data);
  for (int offset = 'h200; offset < 'h1000; offset += 'h3c) read_reg(12'(offset), data);
  for (int index = 0; index < 16; index++) read_reg(12'(rng.below(4096)), data);

  // Writes that must be refused, then everything read back
  for (int offset = 'h4; offset <= 'h30; offset += 4) begin
    if (offset == 'h8 || offset == 'hc || offset == 'h10) continue;
    write_reg(12'(offset), 32'(rng.next()));
  end
  for (int index = 0; index < 12; index++) begin
    write_reg(12'(XC_FWD_BASE + 4 * rng.below(2 * Lanes)), 32'(rng.next()));
  end
  write_reg(12'h01c, 32'(rng.next()));
  write_reg(12'h034, 32'(rng.next()));
  write_reg(12'h180, 32'(rng.next()));
  write_reg(12'h3fc, 32'(rng.next()));
  write_reg(12'h800, 32'(rng.next()));
  write_reg(12'hffc, 32'(rng.next()));
  for (int index = 0; index < 12; index++) begin
    logic [11:0] picks[4] = '{XC_CTRL, XC_MON_CFG, XC_IRQ_ENABLE, XC_TABLE_BASE};
    logic [3:0] strobe = 4'(rng.below(15));
    logic [11:0] address = picks[index%4];
    if (address == XC_TABLE_BASE) address += 12'(4 * rng.below(CODE_ENTRIES));
    raw_access(1'b1, address, 32'(rng.next()), strobe, 3'(rng.below(8)));
  end
  for (int index = 0; index < 8; index++)
    raw_access(1'b0, any_address(), '0, 4'h0, 3'(rng.below(8)));
  write_reg(12'h013, mon_cfg_value(5, 32, 4));
  write_reg(12'h00d, 32'h5);
  read_all();
  for (int entry = 0; entry < CODE_ENTRIES; entry += 17) begin
    read_reg(12'(XC_TABLE_BASE + 4 * entry), data);
  end

  // W1C of EARLY and STAT_CLEAR at the edge an early drop is counted, with no other traffic
  write_reg(XC_IRQ_ENABLE, 32'hf);
  laser_on = 0;
  fill_rate = 0.0;
  echo_chance = 0.0;
  wait_edge(edge_count + 200);
  for (int round = 0; round < 6; round++) begin
    int lane = rng.below(Lanes);
    at = edge_count + 64'(12);
    forced_strobes.push_back(at - 4);
    aimed_events.push_back('{edge_index: at, lane: lane, stamp: 0, after_delay: 0});
    if (round % 2 == 0) aim_write(at + 2, XC_IRQ_STATUS, 32'h1 << IRQ_EARLY);
    else aim_write(at + 2, XC_CTRL, ctrl_value(1, 1, 8) | (32'h1 << CTRL_STAT_CLEAR));
    read_reg(XC_IRQ_STATUS, data);
    read_reg(12'(XC_EARLY_BASE + 4 * lane), data);
    write_reg(XC_IRQ_STATUS, 32'hf);
    run_for(30, 0.2, 0.0);
  end
  write_reg(XC_IRQ_ENABLE, 32'h0);
  write_reg(XC_IRQ_ENABLE, 32'h5);
  fill_rate   = 0.3;
  echo_chance = 0.5;
  start_laser(20, 60);
  run_for(2000, 0.2, 0.05);
endtask

// Resets of kl_xcorr alone in mid-traffic, each followed by an access at the first edge
task automatic test_reset_mid();
  edge_limit = 64'd40_000;
  setup_coding(8, 1);
  write_reg(XC_MON_CFG, mon_cfg_value(2, 32, 4));
  fill_rate = 0.7;
  echo_chance = 0.5;
  parity_rate = 0.02;
  early_share = 0.1;
  boundary_share = 0.1;
  start_laser(5, 40);
  for (int round = 0; round < 15; round++) begin
    run_for(300 + rng.below(500), 0.1, 0.03);
    reset_dut((round < 2) ? 1 : 1 + rng.below(5), round % 3);
    run_for(10 + rng.below(20), 0.2, 0.0);
    load_table(0, 16);
    write_reg(XC_IRQ_ENABLE, 32'hf);
    write_reg(XC_CTRL, ctrl_value(1, 1, 4 + rng.below(6)));
    write_reg(XC_MON_CFG, mon_cfg_value(1 + rng.below(3), 32, 4));
  end
  run_for(500, 0.1, 0.03);
endtask

task automatic run_test(string name);
  case (name)
    "random":      test_random();
    "strobe_rate": test_strobe_rate();
    "code_switch": test_code_switch();
    "laser_stop":  test_laser_stop();
    "shot_ids":    test_shot_ids();
    "saturate":    test_saturate();
    "mon_flag":    test_mon_flag();
    "mon_noflag":  test_mon_noflag();
    "mon_window":  test_mon_window();
    "regs":        test_regs();
    "reset_mid":   test_reset_mid();
    "span_edges":  test_span_edges();
    "seq_corners": test_seq_corners();
    "irq_corners": test_irq_corners();
    "mon_sets":    test_mon_sets();
    "saturate_all": test_saturate_all();
    "reset_edges": test_reset_edges();
    "mon_bin_max": test_mon_bin_max();
    "reset_access": test_reset_access();
    "mon_empty":   test_mon_empty();
    "mon_all_lanes": test_mon_all_lanes();
    "mon_bin_sat": test_mon_bin_sat();
    "mon_end_event": test_mon_end_event();
    "mon_terms":   test_mon_terms();
    "mon_skewed":  test_mon_skewed();
    "mon_cfg_mid": test_mon_cfg_mid();
    default:       $fatal(1, "unknown test %s", name);
  endcase
endtask

`include "kl_xc_corner_tests.svh"
`include "kl_xc_monitor_tests.svh"
