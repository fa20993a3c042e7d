// Monitor tests of the correlator, each window checked directly against the specification's rules
// and every read against the model

// Expected window, kept beside the design
int exp_hist [2][MonBinCount];
int exp_total[2];
int exp_shots[2];

typedef struct {
  int peak;
  int bin;
  int mean;
  int excess;
  bit undecided;
  bit flag;
} mon_result_t;

function automatic void exp_open();
  foreach (exp_hist[set, index]) exp_hist[set][index] = 0;
  exp_total = '{0, 0};
  exp_shots = '{0, 0};
endfunction

// One event of a shot in the given set, with SPAN as it stands before the event's monitor edge
function automatic void exp_event(int set, int span, int stamp);
  int index = stamp >> MonBinShift;
  if (index >= nbins_of(span)) return;
  if (exp_hist[set][index] < MonBinMax) exp_hist[set][index]++;
  exp_total[set]++;
endfunction

function automatic mon_result_t exp_result(int span, int length, int k, int minimum);
  mon_result_t result = '{default: 0};
  int nbins = nbins_of(span);
  int sum = 0;
  int smaller = (exp_shots[0] < exp_shots[1]) ? exp_shots[0] : exp_shots[1];
  for (int index = 0; index < nbins; index++) begin
    int low = (exp_hist[0][index] < exp_hist[1][index]) ? exp_hist[0][index] :
        exp_hist[1][index];
    sum += low;
    if (low > result.peak) begin
      result.peak = low;
      result.bin  = index;
    end
  end
  result.mean = sum / nbins;
  result.excess = (result.peak > result.mean) ? result.peak - result.mean : 0;
  result.undecided = 4 * smaller < length;
  result.flag = !result.undecided && result.excess > minimum &&
      256 * longint'(result.excess) * longint'(result.excess) >
      longint'(k) * longint'(k) * longint'(result.mean);
  return result;
endfunction

// The latches of the last window; exp_total and exp_shots must still hold that window
task automatic expect_window(mon_result_t result, string what);
  expect_reg(MonPeak, '1, 32'(result.peak) | 32'(result.bin) << 16, {what, ": PEAK and BIN"});
  expect_reg(MonMean, '1, 32'(result.mean) | 32'(result.excess) << 16, {what, ": MEAN and EXCESS"});
  expect_reg(MonTotalA, '1, 32'(exp_total[0]), {what, ": TOTAL_A"});
  expect_reg(MonTotalB, '1, 32'(exp_total[1]), {what, ": TOTAL_B"});
  expect_reg(MonShots, '1, 32'(exp_shots[0]) | 32'(exp_shots[1]) << 16, {what, ": SHOTS"});
  expect_reg(XC_STATUS, 32'h3 << StatusFlag,
             32'(result.flag) << StatusFlag | 32'(result.undecided) << StatusUndecided,
             {what, ": FLAG and UNDECIDED"});
endtask

// Windows scheduled ahead. The strobe that ends a window is scheduled with the window, as the
// first shot of the next one, because its events must be planned before the latches are read.
longint unsigned mon_next_strobe = 0;
int              mon_length = 1;
int              mon_k = 0;
int              mon_min = 0;
int              mon_pattern = 0;
int              mon_delay = 0;

// What a window's shots get, taken from the next_ values when its first shot is planned
int              mon_round = 0;
int              mon_fill = 0;
int              mon_extra = 0;
int              mon_bin = 0;
int              mon_goal[2] = '{0, 0};
int              next_round = 0;
int              next_fill = 0;
int              next_extra = 0;
int              next_bin = 0;
int              next_goal[2] = '{0, 0};

localparam int PatternRandom = 0;
localparam int PatternAllLanes = 1;
localparam int PatternSaturate = 2;
localparam int PatternEnds = 3;
localparam int PatternTerms = 4;
localparam int PatternSource = 5;
localparam int PatternEmpty = 6;

task automatic mon_idle();
  while (!tdc.idle() || forced_strobes.size() != 0 || aimed_events.size() != 0) @(negedge clk);
endtask

// Strobe of the next shot, with the shot's set from the delay the port will show
function automatic int mon_strobe(longint unsigned at);
  int set = set_of(corner_next_delay(), corner_span);
  forced_strobes.push_back(at);
  if (corner_code) corner_index = (corner_index + 1) % CODE_ENTRIES;
  return set;
endfunction

// One event counted in the expected window, on a lane that must be free at that edge
function automatic void mon_event(int set, int lane, longint unsigned at, int stamp,
                                  bit bad_parity = 0);
  if (tdc.next_free[lane] > at) $fatal(1, "lane %0d is taken at edge %0d", lane, at);
  tdc.push(lane, at, stamp, bad_parity);
  exp_event(set, corner_span, stamp);
endfunction

// A stamp in the given raw bin
function automatic int bin_stamp(int index);
  return (index << MonBinShift) + rng.below(1 << MonBinShift);
endfunction

// Edges that the events of one shot need, from its strobe's edge on
function automatic int mon_shot_need(int set);
  case (mon_pattern)
    PatternSaturate: return (mon_goal[set] + Lanes - 1) / Lanes + 1;
    PatternTerms: return (nbins_of(corner_span) * mon_fill + mon_extra + Lanes - 1) / Lanes;
    default: return 12;
  endcase
endfunction

// Events of one shot whose strobe is at edge at and whose last edge is last
function automatic void mon_shot_events(int shot, int set, longint unsigned at,
                                        longint unsigned last);
  int used = 0;
  int nbins = nbins_of(corner_span);
  case (mon_pattern)
    PatternRandom: begin
      // All lanes or some, parity errors, stamps below any delay and past NBINS, and a source in
      // one bin of both sets
      used = 1 + rng.below(11);
      for (int cycle = 0; cycle < used; cycle++) begin
        bit all_valid = rng.chance(0.2);
        for (int lane = 0; lane < Lanes; lane++) begin
          int pick = rng.below(100);
          if (!all_valid && rng.chance(0.6)) continue;
          if (pick < 30) mon_event(set, lane, at + 64'(cycle), bin_stamp(mon_bin));
          else if (pick < 40) mon_event(set, lane, at + 64'(cycle), rng.below(512), 1'b1);
          else if (pick < 50) mon_event(set, lane, at + 64'(cycle), rng.below(64));
          else if (pick < 60) begin
            mon_event(set, lane, at + 64'(cycle), (nbins << MonBinShift) +
                      rng.below(TIME_MAX + 1 - (nbins << MonBinShift)));
          end else if (pick < 65) mon_event(set, lane, at + 64'(cycle), bin_stamp(nbins - 1));
          else mon_event(set, lane, at + 64'(cycle), rng.below(nbins << MonBinShift));
        end
      end
    end
    PatternAllLanes: begin
      // Every lane valid in every cycle: all 16 in one bin, 16 split over a few bins, and 16
      // astride the bin limit, in an order that changes with the round
      int kinds = 2 + rng.below(4);
      for (int cycle = 0; cycle < kinds; cycle++) begin
        int kind = (cycle == 0) ? 0 : rng.below(4);
        int spots[4] = '{mon_bin, rng.below(nbins), rng.below(nbins), rng.below(nbins)};
        for (int lane = 0; lane < Lanes; lane++) begin
          int stamp;
          case (kind)
            0: stamp = bin_stamp(mon_bin);
            1: stamp = bin_stamp(spots[lane % (2 + mon_round % 3)]);
            2: stamp = bin_stamp((lane < 8) ? nbins - 1 : nbins);
            default: stamp = bin_stamp((shot % 2 == 0) ? mon_bin : spots[1]);
          endcase
          mon_event(set, lane, at + 64'(cycle), stamp, rng.chance(0.1));
        end
      end
    end
    PatternSaturate: begin
      // mon_goal[set] events into one bin: full cycles of 16 lanes and one partial cycle, the
      // partial one first or last
      int goal = mon_goal[set];
      int partial = goal % Lanes;
      int full = goal / Lanes;
      bit partial_first = rng.chance(0.5);
      used = full + (partial != 0);
      for (int cycle = 0; cycle < used; cycle++) begin
        // the partial cycle first or last
        bit is_partial = (partial != 0) && (partial_first ? cycle == 0 : cycle == used - 1);
        int lanes = is_partial ? partial : Lanes;
        for (int lane = 0; lane < lanes; lane++) begin
          mon_event(set, lane, at + 64'(cycle), bin_stamp(mon_bin));
        end
      end

      // A few events elsewhere, so that the mean is not 0
      for (int lane = 0; lane < Lanes; lane++) begin
        mon_event(set, lane, at + 64'(used), bin_stamp(rng.below(nbins)));
      end
    end
    PatternEnds: begin
      // Events at the strobe's own edge and at the last edge before the next strobe, in one bin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (rng.chance(0.6)) mon_event(set, lane, at, bin_stamp(mon_bin));
        if (rng.chance(0.6)) mon_event(set, lane, last, bin_stamp(mon_bin));
      end
    end
    PatternTerms: begin
      // mon_fill events in every bin below NBINS and mon_extra more in bin mon_bin, 16 lanes a
      // cycle
      int stamps[$];
      for (int index = 0; index < nbins; index++) begin
        repeat (mon_fill) stamps.push_back(bin_stamp(index));
      end
      repeat (mon_extra) stamps.push_back(bin_stamp(mon_bin));
      stamps.shuffle();
      foreach (stamps[index]) begin
        mon_event(set, index % Lanes, at + 64'(index / Lanes), stamps[index]);
      end
    end
    PatternSource: begin
      // An uncoded source on four lanes in one bin, and one echo of ours that hops with the delay
      for (int lane = 0; lane < 4; lane++) mon_event(set, lane, at + 1, bin_stamp(mon_bin));
      mon_event(set, 4, at + 2, 8 * (mon_delay + 700) + rng.below(8));
    end
    default: begin
      // mon_round picks what the two sets get: 0 one bin in both, 1 set A only, 2 set B only,
      // 3 nothing, 4 only stamps past NBINS, 5 different bins in the two sets
      int count = 1 + rng.below(5);
      for (int index = 0; index < count; index++) begin
        int stamp;
        case (mon_round)
          0: stamp = bin_stamp(mon_bin);
          1: stamp = (set == 0) ? bin_stamp(mon_bin) : -1;
          2: stamp = (set == 1) ? bin_stamp(mon_bin) : -1;
          3: stamp = -1;
          4: stamp = (nbins << MonBinShift) + rng.below(TIME_MAX + 1 - (nbins << MonBinShift));
          default: stamp = bin_stamp((set == 0) ? mon_bin : (mon_bin + 1) % nbins);
        endcase
        if (stamp >= 0) mon_event(set, rng.below(Lanes), at + 64'(2 * index), stamp);
      end
    end
  endcase
endfunction

// A shot at mon_next_strobe, whose events are planned before the next strobe is. The first shot of
// a window leaves at least 48 edges for the checks of the window before it.
task automatic mon_shot(int shot);
  longint unsigned at = mon_next_strobe;
  int delay = corner_next_delay();
  int set = mon_strobe(at);
  int need = mon_shot_need(set);
  int gap = (shot == 0) ? 48 + rng.below(16) : 4 + rng.below(16);
  if (gap < need + 2) gap = need + 2;
  exp_shots[set]++;
  mon_delay = delay;
  mon_shot_events(shot, set, at, at + 64'(gap - 1));
  mon_next_strobe = at + 64'(gap);
endtask

task automatic mon_first_shot();
  mon_round = next_round;
  mon_fill  = next_fill;
  mon_extra = next_extra;
  mon_bin   = next_bin;
  mon_goal  = next_goal;
  exp_open();
  mon_shot(0);
endtask

// Monitor off once the planned shots are done, then the settings, the monitor on and the next
// window's first shot
task automatic mon_start(int length, int k, int minimum);
  mon_idle();
  put_ctrl(corner_code, 0, corner_span, 0, 0);
  write_reg(XC_MON_CFG, mon_cfg_value(length, k, minimum));
  put_ctrl(corner_code, 1, corner_span, 0, 0);
  mon_length = (length == 0) ? 1 : length;
  mon_k = k;
  mon_min = minimum;
  mon_next_strobe = edge_count + 8;
  mon_first_shot();
endtask

// Shots 2 to W of the open window and the strobe that ends it; returns the window's result and
// the edge of its ending strobe. Leaves exp_total and exp_shots of the ended window for the
// checks, and keeps the next window's first shot apart until mon_next_window.
mon_result_t     mon_ended;
int              mon_ended_total[2];
int              mon_ended_shots[2];

task automatic mon_window(output longint unsigned end_edge);
  for (int shot = 1; shot < mon_length; shot++) mon_shot(shot);
  end_edge = mon_next_strobe;
  mon_ended = exp_result(corner_span, mon_length, mon_k, mon_min);
  mon_ended_total = exp_total;
  mon_ended_shots = exp_shots;
  mon_first_shot();
endtask

// Reads the latches of the window ended at end_edge and compares them
task automatic mon_check(longint unsigned end_edge, string what);
  int open_total[2] = exp_total;
  int open_shots[2] = exp_shots;
  wait_edge(end_edge + 64'(MonLatchEdges) + 1);
  exp_total = mon_ended_total;
  exp_shots = mon_ended_shots;
  expect_window(mon_ended, what);
  exp_total = open_total;
  exp_shots = open_shots;
  if (edge_count + 2 > mon_next_strobe) $fatal(1, "checks of %s ran into the next shot", what);
endtask

// Code table of random delays, or set A on even entries and set B on odd ones
task automatic mon_table(int span, bit alternate);
  int half = (span_mask(span) + 1) / 2;
  for (int entry = 0; entry < CODE_ENTRIES; entry++) begin
    int delay = rng.below(span_mask(span) + 1);
    if (alternate) delay = rng.below(half) + ((entry % 2) ? half : 0);
    put_entry(entry, 32'(delay | rng.below(1 << DELAY_W) & ~span_mask(span)));
  end
  write_reg(XC_IRQ_ENABLE, IrqAll);
  put_ctrl(1, 0, span, 1, 0);
endtask

// Every event followed into its shot's set and bin: random delays and spans, windows of 2 to 6
// shots, all lanes valid in some cycles, parity errors, stamps below the delay and past NBINS,
// the monitor off with events between runs of windows
task automatic test_mon_sets();
  longint unsigned end_edge;
  edge_limit = 64'd60_000;
  mon_pattern = PatternRandom;
  mon_table(8, 0);
  for (int run = 0; run < 8; run++) begin
    int span = 8 + rng.below(3);
    mon_idle();
    if (run % 2 == 1) begin
      // Events with the monitor off are not counted in any window
      longint unsigned at;
      put_ctrl(1, 0, span, 0, 0);
      at = edge_count + 4;
      void'(mon_strobe(at));
      for (int cycle = 0; cycle < 8; cycle++) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (rng.chance(0.5)) tdc.push(lane, at + 64'(cycle), bin_stamp(mon_bin), 1'b0);
        end
      end
      mon_idle();
    end
    corner_span = span;
    next_bin = rng.below(nbins_of(span));
    mon_start(2 + rng.below(5), rng.below(256), rng.below(8));
    for (int window = 0; window < 5; window++) begin
      next_bin = rng.below(nbins_of(span));
      mon_window(end_edge);
      mon_check(end_edge, $sformatf("run %0d window %0d", run, window));
    end
  end
endtask

// All 16 lanes into one bin in one cycle, 16 lanes split over a few bins, and 16 astride the bin
// limit, in windows of two shots, one of each set
task automatic test_mon_all_lanes();
  longint unsigned end_edge;
  edge_limit = 64'd40_000;
  mon_pattern = PatternAllLanes;
  mon_table(8 + rng.below(3), 1);
  next_bin = rng.below(nbins_of(corner_span));
  mon_start(2, 16 * rng.below(8), rng.below(16));
  for (int round = 0; round < 24; round++) begin
    next_round = round + 1;
    next_bin = rng.below(nbins_of(corner_span));
    mon_window(end_edge);
    mon_check(end_edge, $sformatf("round %0d", round));
  end
endtask

// A bin of each set driven to 4,094, 4,095 and past it, by 16 lanes at once and by a last partial
// cycle, with the totals going on. K and MIN at random, up to their largest values.
task automatic test_mon_bin_sat();
  int goals[6][2] = '{
      '{4095, 4096},
      '{4094, 5000},
      '{4200, 4200},
      '{4106, 4095},
      '{4079, 4111},
      '{4095, 4095}
  };
  longint unsigned end_edge;
  edge_limit = 64'd80_000;
  mon_pattern = PatternSaturate;
  mon_table(8 + rng.below(3), 1);
  next_bin = rng.below(nbins_of(corner_span));
  next_goal = goals[0];
  mon_start(2, 0, 0);
  for (int round = 0; round < 12; round++) begin
    int pick = (round + 1) % 6;
    int k = round_robin_k(round);
    int minimum = (round % 4 == 3) ? 4095 - rng.below(40) : rng.below(4096);
    next_goal = ((round + 1) % 2 == 1) ? '{goals[pick][1], goals[pick][0]} : goals[pick];
    next_bin = rng.below(nbins_of(corner_span));

    // K and MIN for the window ended next, written while it is open
    write_reg(XC_MON_CFG, mon_cfg_value(2, k, minimum));
    mon_k = k;
    mon_min = minimum;
    mon_window(end_edge);
    mon_check(end_edge, $sformatf("bin goals %0d and %0d", mon_goal[0], mon_goal[1]));
  end
endtask

function automatic int round_robin_k(int round);
  int picks[4] = '{0, 255, 16, 64};
  return (round % 4 == 3) ? rng.below(256) : picks[round % 4];
endfunction

// Windows whose ending strobe's edge carries events, which count in the new window, and whose
// edge before carries events of the old one. Then windows of one shot ending at consecutive edges,
// each with its own number of events at its own edge.
task automatic test_mon_end_event();
  longint unsigned end_edge;
  longint unsigned at;
  int sets[9];
  edge_limit = 64'd40_000;
  mon_pattern = PatternEnds;
  mon_table(8, 0);
  for (int run = 0; run < 3; run++) begin
    next_bin = rng.below(nbins_of(corner_span));
    mon_start(1 + run, 0, 0);
    for (int window = 0; window < 6; window++) begin
      next_bin = rng.below(nbins_of(corner_span));
      mon_window(end_edge);
      mon_check(end_edge, $sformatf("run %0d window %0d", run, window));
    end
  end

  // Windows of one shot at consecutive edges: every third one is read in the one edge in which
  // its latches show, since a read takes three edges
  mon_idle();
  put_ctrl(1, 0, corner_span, 0, 0);
  write_reg(XC_MON_CFG, mon_cfg_value(1, 0, 0));
  put_ctrl(1, 1, corner_span, 0, 0);
  at = edge_count + 10;
  for (int shot = 0; shot < 9; shot++) begin
    sets[shot] = mon_strobe(at + 64'(shot));
    for (int lane = 0; lane <= shot; lane++) begin
      tdc.push(lane, at + 64'(shot), bin_stamp(rng.below(nbins_of(corner_span))), 1'b0);
    end
  end
  for (int shot = 0; shot < 8; shot += 3) begin
    logic [31:0] total;
    longint unsigned done_edge;
    longint unsigned shows = at + 64'(shot + 1 + MonLatchEdges + 1);
    wait_edge(shows - 2);
    read_done((sets[shot] == 0) ? MonTotalA : MonTotalB, total, done_edge);
    if (done_edge != shows) $fatal(1, "latch read ended at edge %0d, not %0d", done_edge, shows);
    if (total != 32'(shot + 1)) begin
      report_error($sformatf("window of shot %0d at consecutive edges: total %0d", shot, total));
    end
  end
  mon_idle();
endtask

// Each term of the flag failing alone. Every bin below NBINS holds the same count in both sets,
// which makes MEAN that count, and one bin holds more, which makes EXCESS the difference.
typedef struct {
  int fill;
  int extra;
  int k;
  int minimum;
  bit flag;
} term_case_t;

task automatic test_mon_terms();
  // K 4.0 over MEAN 4 needs EXCESS 9: 256 x 8^2 equals 64^2 x 4. K 3.0 over MEAN 9 needs 10,
  // K 15.9 over MEAN 25 needs 80, and MEAN 0 passes the root term with any EXCESS.
  term_case_t cases[14] = '{
      '{fill: 4, extra: 20, k: 64, minimum: 20, flag: 0},
      '{fill: 4, extra: 20, k: 64, minimum: 19, flag: 1},
      '{fill: 4, extra: 20, k: 64, minimum: 100, flag: 0},
      '{fill: 4, extra: 8, k: 64, minimum: 7, flag: 0},
      '{fill: 4, extra: 9, k: 64, minimum: 7, flag: 1},
      '{fill: 4, extra: 8, k: 65, minimum: 0, flag: 0},
      '{fill: 9, extra: 9, k: 48, minimum: 0, flag: 0},
      '{fill: 9, extra: 10, k: 48, minimum: 9, flag: 1},
      '{fill: 9, extra: 10, k: 48, minimum: 10, flag: 0},
      '{fill: 0, extra: 1, k: 255, minimum: 0, flag: 1},
      '{fill: 0, extra: 1, k: 255, minimum: 1, flag: 0},
      '{fill: 25, extra: 79, k: 255, minimum: 10, flag: 0},
      '{fill: 25, extra: 80, k: 255, minimum: 10, flag: 1},
      '{fill: 25, extra: 80, k: 255, minimum: 80, flag: 0}
  };
  longint unsigned end_edge;
  logic [31:0] status;
  edge_limit = 64'd60_000;
  mon_pattern = PatternTerms;
  mon_table(8, 1);
  write_reg(XC_IRQ_STATUS, IrqAll);
  next_fill = cases[0].fill;
  next_extra = cases[0].extra;
  next_bin = rng.below(nbins_of(corner_span));
  mon_start(2, 0, 0);
  for (int round = 0; round < 14; round++) begin
    term_case_t now = cases[round];
    if (round < 13) begin
      next_fill = cases[round+1].fill;
      next_extra = cases[round+1].extra;
      next_bin = rng.below(nbins_of(corner_span));
    end
    write_reg(XC_MON_CFG, mon_cfg_value(2, now.k, now.minimum));
    mon_k = now.k;
    mon_min = now.minimum;
    mon_window(end_edge);
    if (mon_ended.flag != now.flag || mon_ended.excess != now.extra ||
        mon_ended.mean != now.fill) begin
      $fatal(1, "flag term case %0d does not hold what it should test", round);
    end
    mon_check(end_edge, $sformatf("MEAN %0d EXCESS %0d K %0d/16 MIN %0d", now.fill, now.extra,
                                  now.k, now.minimum));
    read_reg(XC_IRQ_STATUS, status);
    if (status[IRQ_INTERFERENCE] !== now.flag || status[IrqUndecided] !== 1'b0) begin
      report_error($sformatf("flag term case %0d: IRQ_STATUS %02h", round, status[4:0]));
    end
    write_reg(XC_IRQ_STATUS, IrqAll);
  end
endtask

// Undecided windows: tables that put the delays of a window in one half of the span, or too few
// in one half, and coding off, each with an uncoded source that a decided window flags
task automatic test_mon_skewed();
  // Window length and the number of its shots in set B (-1: coding off)
  int plans[13][2] = '{
      '{16, 0},
      '{16, 16},
      '{16, 3},
      '{16, 4},
      '{16, 12},
      '{16, 13},
      '{64, 0},
      '{3, 1},
      '{4, 1},
      '{5, 1},
      '{2, 0},
      '{16, -1},
      '{64, 32}
  };
  longint unsigned end_edge;
  logic [31:0] count;
  logic [31:0] status;
  edge_limit = 64'd80_000;
  mon_pattern = PatternSource;
  mon_table(8, 0);
  for (int round = 0; round < 13; round++) begin
    int length = plans[round][0];
    int upper = plans[round][1];
    int marks[$];
    bit coding = (upper >= 0);

    // The window's delays from the current index on, in set B where marked
    mon_idle();
    for (int shot = 0; shot < length; shot++) marks.push_back(shot < upper);
    marks.shuffle();
    for (int shot = 0; shot < length; shot++) begin
      put_entry((corner_index + shot) % CODE_ENTRIES, 32'(rng.below(128) + 128 * marks[shot]));
    end
    put_ctrl(coding, 0, 8, 0, 0);
    read_reg(XC_MON_COUNT, count);
    write_reg(XC_IRQ_STATUS, IrqAll);
    next_bin = rng.below(nbins_of(8));
    mon_start(length, 16, 0);
    mon_window(end_edge);
    if (mon_ended.undecided != (4 * ((upper < 0) ? 0 : (upper < length - upper) ? upper :
                                     length - upper) < length) || mon_ended.flag == mon_ended.undecided) begin
      $fatal(1, "skewed table %0d does not hold what it should test", round);
    end
    mon_check(end_edge, $sformatf("window of %0d shots, %0d in set B", length, upper));
    expect_reg(XC_MON_COUNT, 32'hffff_ffff, count + 32'h1 + (32'(mon_ended.flag) << 16),
               "windows ended and flagged");
    read_reg(XC_IRQ_STATUS, status);
    if (status[IRQ_INTERFERENCE] !== mon_ended.flag ||
        status[IrqUndecided] !== mon_ended.undecided || status[IRQ_WINDOW] !== 1'b1) begin
      report_error($sformatf("skewed table %0d: IRQ_STATUS %02h", round, status[4:0]));
    end
  end
endtask

// Monitor settings written while a window is open: WINDOW applies from the next window, K and MIN
// as they stand before the ending strobe's monitor edge, SPAN to the sets of the shots after it,
// to the bin limit of the events after it and to the result, and MON_EN cleared abandons the
// window. Then random writes of all of them at and around strobes, checked by the model.
task automatic test_mon_cfg_mid();
  longint unsigned end_edge;
  longint unsigned at;
  logic [31:0] count;
  edge_limit = 64'd80_000;
  mon_pattern = PatternTerms;
  mon_table(8, 1);

  // WINDOW 3 changed to 2 after the window's first shot
  next_fill = 1;
  next_extra = 12;
  next_bin = rng.below(nbins_of(8));
  mon_start(3, 0, 0);
  wait_edge(mon_next_strobe - 20);
  write_reg(XC_MON_CFG, mon_cfg_value(2, 0, 0));
  mon_window(end_edge);
  mon_check(end_edge, "window of 3 shots with WINDOW 2 written in it");
  mon_length = 2;
  mon_window(end_edge);
  mon_check(end_edge, "window of 2 shots after it");

  // K and MIN written from three edges before the ending strobe to three after it. The window's
  // EXCESS is 12 over MEAN 1: MIN 11 flags, MIN 12 does not.
  for (int round = 0; round < 14; round++) begin
    int offset = round % 7 - 3;
    int min_old = (round < 7) ? 11 : 12;
    int min_new = 23 - min_old;
    write_reg(XC_MON_CFG, mon_cfg_value(2, 16, min_old));
    mon_min = (offset <= 1) ? min_new : min_old;
    mon_k = 16;
    mon_window(end_edge);
    aim_write(end_edge + 64'(offset), XC_MON_CFG, mon_cfg_value(2, 16, min_new));
    mon_ended.flag = mon_ended.excess > mon_min;
    mon_check(end_edge, $sformatf("MIN %0d written at %0d of the window's end", min_new, offset));
  end

  // SPAN raised from 8 to 10 and lowered from 10 to 8 between the two shots of a window, with
  // events in bins 144 to 191 before and after the write
  for (int round = 0; round < 8; round++) begin
    int old_span = (round % 2 == 0) ? 8 : 10;
    int new_span = 18 - old_span;
    int set;
    int length = 2;
    mon_idle();
    put_ctrl(1, 0, old_span, 0, 0);
    write_reg(XC_MON_CFG, mon_cfg_value(length, 16, 0));
    put_ctrl(1, 1, old_span, 0, 0);
    exp_open();
    at = edge_count + 10;
    for (int shot = 0; shot <= length; shot++) begin
      longint unsigned strobe_at = at + 64'(40 * shot);
      if (shot == 1) corner_span = new_span;
      set = mon_strobe(strobe_at);
      if (shot == length) break;
      exp_shots[set]++;
      for (int lane = 0; lane < Lanes; lane++) begin
        int index = (lane < 8) ? 144 + rng.below(48) : 20 + rng.below(4);
        mon_event(set, lane, strobe_at + 64'(1 + rng.below(10)), bin_stamp(index));
      end
    end
    aim_write(at + 20, XC_CTRL, ctrl_value(1, 1, new_span));
    mon_ended = exp_result(new_span, length, 16, 0);
    mon_ended_total = exp_total;
    mon_ended_shots = exp_shots;
    mon_next_strobe = at + 64'(40 * length + 60);
    mon_check(at + 64'(40 * length), $sformatf("SPAN %0d to %0d in a window", old_span, new_span));
  end

  // MON_EN cleared one edge before the ending strobe's monitor edge abandons the window, and at
  // that edge or later leaves it to be reported
  for (int round = 0; round < 6; round++) begin
    int offset = round % 3;
    mon_idle();
    corner_span = 8;
    next_fill = 0;
    next_extra = 1;
    mon_start(2, 0, 0);
    read_reg(XC_MON_COUNT, count);
    mon_window(end_edge);
    aim_write(end_edge + 64'(offset + 1), XC_CTRL, ctrl_value(1, 0, 8));
    wait_edge(end_edge + 64'(MonLatchEdges) + 2);
    expect_reg(XC_MON_COUNT, 32'hffff, count + ((offset == 0) ? 0 : 1),
               $sformatf("window ended with MON_EN cleared at %0d of its end", offset + 1));
    if (offset != 0) begin
      exp_total = mon_ended_total;
      exp_shots = mon_ended_shots;
      expect_window(mon_ended, "window left to be reported");
    end
  end

  // Random settings written at and around strobes in traffic
  mon_idle();
  load_table(0, CODE_ENTRIES);
  write_reg(XC_CTRL, ctrl_value(1, 1, 8));
  fill_rate = 0.4;
  echo_chance = 0.6;
  interferer_chance = 0.5;
  background_count = 1;
  parity_rate = 0.02;
  early_share = 0.1;
  period_min = 30;
  period_max = 60;
  for (int round = 0; round < 40; round++) begin
    at = edge_count + 64'(8 + rng.below(6));
    forced_strobes.push_back(at);
    case (rng.below(3))
      0: aim_write(at + 64'(rng.below(5)) - 2, XC_MON_CFG, random_mon_cfg(4));
      1: aim_write(at + 64'(rng.below(5)) - 2, XC_CTRL, ctrl_value(1, 1, 7 + rng.below(5)));
      default: aim_write(at + 64'(rng.below(5)) - 2, XC_CTRL, ctrl_value(1, rng.chance(0.7), 8));
    endcase
    run_for(20 + rng.below(40), 0.1, 0.0);
  end
endtask

// One window of two shots, one of each set, with 66,000 events in one set and over 4,095 in the
// other, nearly all in one bin, so that the peak saturates at 4,095 while the totals go past 16
// bits, at a span from 7 to 15
task automatic test_mon_bin_max();
  int span = 7 + rng.below(9);
  longint unsigned end_edge;
  edge_limit = 64'd80_000;
  mon_pattern = PatternSaturate;
  mon_table(span, 1);
  next_bin = rng.below(nbins_of(span));
  next_goal = rng.chance(0.5) ? '{66_000, 4_096 + rng.below(200)} :
      '{4_096 + rng.below(200), 66_000};
  mon_start(2, (seed % 2 == 1) ? 16 + rng.below(240) : rng.below(16), rng.below(4096));
  next_goal = '{1, 1};
  mon_window(end_edge);
  mon_check(end_edge, "saturated bins");
endtask

// Windows of two shots in turn: events in one bin of both sets, of set A only, of set B only,
// none, only stamps past NBINS, and different bins in the two sets
task automatic test_mon_empty();
  longint unsigned end_edge;
  edge_limit = 64'd40_000;
  mon_pattern = PatternEmpty;
  mon_table(8, 1);
  next_round = 0;
  next_bin = rng.below(nbins_of(8));
  mon_start(2, rng.below(256), 0);
  for (int round = 0; round < 24; round++) begin
    next_round = (round + 1) % 6;
    next_bin = rng.below(nbins_of(8));
    mon_window(end_edge);
    mon_check(end_edge, $sformatf("round %0d", round));
  end
endtask
