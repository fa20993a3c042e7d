// Accumulator testbench, checked against a plain count array per lane and bank
module tb_kl_hist;
  import kl_pkg::*;

  localparam int HALF_PERIOD = 1;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int IDLE_TIMEOUT = 8;
  localparam int SAT_LATENCY_MAX = 6;
  localparam int ERRORS_SHOWN = 20;
  localparam int INIT_LIMIT = 4 * WORDS;
  localparam int MACRO_WORDS = 128;

  typedef struct {
    bit valid;
    int unsigned bin;
    bit bank;
  } step_t;

  typedef struct {
    longint unsigned due;
    int lane;
    int bank;
    int word;
    logic [WORD_W-1:0] data;
    bit zero;
  } response_t;

  typedef enum int {
    FILL_IDLE,
    FILL_OTHER_WORD,
    FILL_OTHER_BANK,
    FILL_NEIGHBOUR
  } fill_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bin_saturated;

  // Stimulus
  logic [LANES-1:0] tb_valid = '0;
  logic [LANES-1:0][BIN_W-1:0] tb_bin = '0;
  logic [LANES-1:0] tb_bank = '0;
  logic [ENGINES-1:0] tb_req_valid = '0;
  logic [ENGINES-1:0][LANE_W-1:0] tb_req_lane = '0;
  logic [ENGINES-1:0] tb_req_bank = '0;
  logic [ENGINES-1:0][WORD_ADDR_W-1:0] tb_req_word = '0;
  logic [ENGINES-1:0] rsp_valid;
  logic [ENGINES-1:0][WORD_W-1:0] rsp_data;

  // Model and bookkeeping
  int unsigned model[LANES][BANKS][BINS];
  response_t expected[ENGINES][$];
  longint unsigned sat_expected[$];
  longint unsigned sat_seen[$];
  step_t script[LANES][$];
  longint unsigned cycle = 0;
  longint unsigned clock_count = 0;
  longint unsigned taken = 0;
  longint unsigned responses = 0;
  int checks = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int init_cycles = 0;
  bit confirm_zero = 1'b0;
  logic [BANKS-1:0] took_bank = '0;
  bit traffic_stop = 1'b0;

  kl_evt_if u_evt_if ();
  kl_bank_if u_bank0_if ();
  kl_bank_if u_bank1_if ();

  kl_hist u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .evt          (u_evt_if),
      .bank0        (u_bank0_if),
      .bank1        (u_bank1_if),
      .bin_saturated(bin_saturated)
  );

  assign u_evt_if.valid = tb_valid;
  assign u_evt_if.bin = tb_bin;
  assign u_evt_if.bank = tb_bank;
  assign u_bank0_if.req_valid = tb_req_valid[0];
  assign u_bank0_if.req_lane = tb_req_lane[0];
  assign u_bank0_if.req_bank = tb_req_bank[0];
  assign u_bank0_if.req_word = tb_req_word[0];
  assign u_bank1_if.req_valid = tb_req_valid[1];
  assign u_bank1_if.req_lane = tb_req_lane[1];
  assign u_bank1_if.req_bank = tb_req_bank[1];
  assign u_bank1_if.req_word = tb_req_word[1];
  assign rsp_valid = {u_bank1_if.rsp_valid, u_bank0_if.rsp_valid};
  assign rsp_data = {u_bank1_if.rsp_data, u_bank0_if.rsp_data};

  always #HALF_PERIOD clk = ~clk;

  // Random RAM contents before reset, which the initial clear must remove
  for (genvar lane = 0; lane < LANES; lane++) begin : g_preload_lane
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_preload_bank
      for (genvar row = 0; row < WORDS / MACRO_WORDS; row++) begin : g_preload_row
        initial begin
          for (int word = 0; word < MACRO_WORDS; word++) begin
            u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.g_macro.g_row[row].g_column[0].u_macro
                .mem[word] = {
              $urandom, $urandom
            };
          end
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    clock_count++;
    if (clock_count > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_kl_hist: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= ERRORS_SHOWN) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic logic [WORD_W-1:0] model_word(input int lane, input int bank, input int word);
    logic [WORD_W-1:0] data;
    for (int field = 0; field < BINS_PER_WORD; field++) begin
      data[field*CNT_W+:CNT_W] = CNT_W'(model[lane][bank][word*BINS_PER_WORD+field]);
    end
    return data;
  endfunction

  // Model, sampled at every edge out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      bit saturate_now;
      cycle++;
      if (!u_evt_if.init_done) begin
        init_cycles++;
      end

      // An event is in pipe_busy from the cycle after it is taken
      check((u_evt_if.pipe_busy & took_bank) == took_bank, $sformatf(
            "pipe_busy %b in the cycle after events of banks %b were taken",
            u_evt_if.pipe_busy,
            took_bank
            ));

      // Events
      saturate_now = 1'b0;
      took_bank = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (u_evt_if.valid[lane] && u_evt_if.ready[lane]) begin
          int bank;
          int bin;
          bank = int'(u_evt_if.bank[lane]);
          bin = int'(u_evt_if.bin[lane]);
          took_bank[bank] = 1'b1;
          taken++;
          if (model[lane][bank][bin] < CNT_MAX) begin
            model[lane][bank][bin]++;
            if (model[lane][bank][bin] == CNT_MAX) begin
              saturate_now = 1'b1;
            end
          end
        end
      end
      if (saturate_now) begin
        sat_expected.push_back(cycle);
      end
      if (bin_saturated) begin
        sat_seen.push_back(cycle);
      end
      check(u_evt_if.init_done ? (&u_evt_if.ready) : (u_evt_if.ready == '0),
            "ready does not follow init_done");

      // Responses due now
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (rsp_valid[engine]) begin
          if (expected[engine].size() == 0 || expected[engine][0].due != cycle) begin
            check(1'b0, $sformatf("engine %0d: response without a request", engine));
          end else begin
            response_t want;
            want = expected[engine].pop_front();
            responses++;
            check(rsp_data[engine] === want.data, $sformatf(
                  "engine %0d lane %0d bank %0d word %0d: read %h, model %h",
                  engine,
                  want.lane,
                  want.bank,
                  want.word,
                  rsp_data[engine],
                  want.data
                  ));
            if (want.zero) begin
              check(rsp_data[engine] === '0, $sformatf(
                    "lane %0d bank %0d word %0d: not zero after clear: %h",
                    want.lane,
                    want.bank,
                    want.word,
                    rsp_data[engine]
                    ));
            end
          end
        end else if (expected[engine].size() != 0 && expected[engine][0].due <= cycle) begin
          void'(expected[engine].pop_front());
          check(1'b0, $sformatf("engine %0d: response missing", engine));
        end
      end

      // Read and clear requests
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (rsp_valid[engine] !== 1'b1 && rsp_valid[engine] !== 1'b0) begin
          check(1'b0, $sformatf("engine %0d: rsp_valid unknown", engine));
        end
        if (tb_req_valid[engine]) begin
          response_t want;
          want.due  = cycle + BANK_READ_LATENCY;
          want.lane = int'(tb_req_lane[engine]);
          want.bank = int'(tb_req_bank[engine]);
          want.word = int'(tb_req_word[engine]);
          want.data = model_word(want.lane, want.bank, want.word);
          want.zero = confirm_zero;
          expected[engine].push_back(want);
          for (int field = 0; field < BINS_PER_WORD; field++) begin
            model[want.lane][want.bank][want.word*BINS_PER_WORD+field] = 0;
          end
        end
      end
    end
  end

  // Stimulus helpers
  // Idle inputs carry random values
  task automatic idle_events();
    @(posedge clk);
    tb_valid <= '0;
    for (int lane = 0; lane < LANES; lane++) begin
      tb_bin[lane]  <= BIN_W'($urandom);
      tb_bank[lane] <= 1'($urandom);
    end
  endtask

  task automatic idle_engine(input int engine);
    tb_req_valid[engine] <= 1'b0;
    tb_req_lane[engine]  <= LANE_W'($urandom);
    tb_req_bank[engine]  <= 1'($urandom);
    tb_req_word[engine]  <= WORD_ADDR_W'($urandom);
  endtask

  task automatic play();
    bit more;
    do begin
      more = 1'b0;
      @(posedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        if (script[lane].size() != 0) begin
          step_t step;
          step = script[lane].pop_front();
          tb_valid[lane] <= step.valid;
          tb_bin[lane]   <= step.valid ? BIN_W'(step.bin) : BIN_W'($urandom);
          tb_bank[lane]  <= step.valid ? step.bank : 1'($urandom);
          more = 1'b1;
        end else begin
          tb_valid[lane] <= 1'b0;
          tb_bin[lane]   <= BIN_W'($urandom);
          tb_bank[lane]  <= 1'($urandom);
        end
      end
    end while (more);
  endtask

  task automatic wait_idle(input int bank);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (u_evt_if.pipe_busy[bank] && waited < IDLE_TIMEOUT);
    check(!u_evt_if.pipe_busy[bank], $sformatf(
          "bank %0d still busy after %0d cycles", bank, IDLE_TIMEOUT));
  endtask

  // Random events. mode 0 and 1 pick that bank, 2 picks at random. A tight window hits eight
  // bins in two words per lane.
  task automatic traffic(input int cycles, input int density, input int mode, input bit tight);
    int count;
    int unsigned base[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      base[lane] = $urandom_range(BINS / BINS_PER_WORD - 2) * BINS_PER_WORD;
    end
    count = 0;
    while ((cycles == 0) ? !traffic_stop : (count < cycles)) begin
      @(posedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        tb_valid[lane] <= ($urandom_range(99) < density);
        tb_bin[lane]   <= BIN_W'(tight ? base[lane] + $urandom_range(7) : $urandom_range(BINS - 1));
        tb_bank[lane]  <= (mode == 2) ? 1'($urandom_range(1)) : 1'(mode);
      end
      count++;
    end
    idle_events();
  endtask

  // One engine reads and clears every word of its lanes in shuffled order
  task automatic engine_pass(input int engine, input int bank);
    for (int lane = engine; lane < LANES; lane += ENGINES) begin
      int words[$];
      for (int word = 0; word < WORDS; word++) begin
        words.push_back(word);
      end
      words.shuffle();
      foreach (words[index]) begin
        @(posedge clk);
        tb_req_valid[engine] <= 1'b1;
        tb_req_lane[engine]  <= LANE_W'(lane);
        tb_req_bank[engine]  <= 1'(bank);
        tb_req_word[engine]  <= WORD_ADDR_W'(words[index]);
        if ($urandom_range(7) == 0) begin
          @(posedge clk);
          idle_engine(engine);
        end
      end
    end
    @(posedge clk);
    idle_engine(engine);
  endtask

  // Read and clear every word of one bank per engine, checking each word against the model
  task automatic drain(input int bank0, input int bank1, input bit zero);
    confirm_zero = zero;
    fork
      engine_pass(0, bank0);
      engine_pass(1, bank1);
    join
    repeat (BANK_READ_LATENCY + 2) @(posedge clk);
    for (int engine = 0; engine < ENGINES; engine++) begin
      check(expected[engine].size() == 0, $sformatf("engine %0d: responses outstanding", engine));
    end
    confirm_zero = 1'b0;
  endtask

  // Stop events, then drain both banks and confirm that they read zero
  task automatic check_banks();
    idle_events();
    for (int bank = 0; bank < BANKS; bank++) begin
      wait_idle(bank);
    end
    for (int pass = 0; pass < 2; pass++) begin
      drain(0, 1, pass == 1);
      drain(1, 0, pass == 1);
    end
  endtask

  task automatic check_saturation();
    longint unsigned latency;
    check(sat_seen.size() == sat_expected.size(), $sformatf(
          "%0d saturation pulses, %0d expected", sat_seen.size(), sat_expected.size()));
    if (sat_seen.size() != 0 && sat_expected.size() != 0) begin
      latency = sat_seen[0] - sat_expected[0];
      check(latency >= 1 && latency <= SAT_LATENCY_MAX, $sformatf(
            "saturation pulse latency %0d", latency));
      for (int index = 0; index < sat_seen.size() && index < sat_expected.size(); index++) begin
        check(sat_seen[index] - sat_expected[index] == latency, $sformatf(
              "saturation pulse %0d at cycle %0d, event at %0d",
              index,
              sat_seen[index],
              sat_expected[index]
              ));
      end
    end
    sat_seen.delete();
    sat_expected.delete();
  endtask

  task automatic finish_test(input string name, input int errors_before);
    check_saturation();
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors - errors_before);
    end
  endtask

  // Directed hazards: a target bin repeated with a filler of the given kind and length between
  task automatic hazard_script(input fill_e fill, input int gap, input int repeats);
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned target;
      bit bank;
      target = $urandom_range(BINS - 1);
      bank   = 1'($urandom_range(1));
      for (int lead = 0; lead < lane % 3; lead++) begin
        script[lane].push_back('{1'b0, 0, 1'b0});
      end
      repeat (repeats) begin
        script[lane].push_back('{1'b1, target, bank});
        for (int step = 0; step < gap; step++) begin
          case (fill)
            FILL_IDLE: script[lane].push_back('{1'b0, 0, 1'b0});
            FILL_OTHER_WORD:
            script[lane].push_back(
                '{1'b1, (target + BINS_PER_WORD * (1 + $urandom_range(3))) % BINS, bank});
            FILL_OTHER_BANK: script[lane].push_back('{1'b1, target, !bank});
            default:
            script[lane].push_back('{1'b1, (target & ~3) | ((target + 1 + $urandom_range(2)) & 3),
                                   bank});
          endcase
        end
      end
    end
  endtask

  // Tests
  task automatic test_init();
    int errors_before;
    errors_before = errors;
    check(init_cycles == WORDS, $sformatf(
          "initial clear took %0d cycles, %0d expected", init_cycles, WORDS));
    check_banks();
    finish_test("init clear of random RAM contents", errors_before);
  endtask

  task automatic test_hazards();
    int errors_before;
    errors_before = errors;
    for (int fill = FILL_IDLE; fill <= FILL_NEIGHBOUR; fill++) begin
      for (int gap = 0; gap <= 4; gap++) begin
        hazard_script(fill_e'(fill), gap, 12);
        play();
      end
    end

    // All four bins of one word in turn, then in random order
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned base;
      bit bank;
      base = $urandom_range(WORDS - 1) * BINS_PER_WORD;
      bank = 1'(lane % 2);
      for (int step = 0; step < 64; step++) begin
        script[lane].push_back('{1'b1, base + step % BINS_PER_WORD, bank});
      end
      for (int step = 0; step < 64; step++) begin
        script[lane].push_back('{1'b1, base + $urandom_range(3), bank});
      end
    end
    play();
    check_banks();
    finish_test("directed hazards", errors_before);
  endtask

  task automatic test_bursts();
    int errors_before;
    errors_before = errors;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned target;
        target = $urandom_range(BINS - 1);
        for (int step = 0; step < 256; step++) begin
          script[lane].push_back('{1'b1, target, 1'(bank)});
        end
      end
      play();
    end
    check_banks();
    finish_test("256-cycle bursts on one bin", errors_before);
  endtask

  task automatic test_saturation();
    int errors_before;
    errors_before = errors;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned target;
      bit bank;
      target = $urandom_range(BINS - 1);
      bank   = 1'(lane % 2);
      for (int lead = 0; lead < 2 * lane; lead++) begin
        script[lane].push_back('{1'b0, 0, 1'b0});
      end
      for (int step = 0; step < CNT_MAX + 64; step++) begin
        // Odd lanes put a neighbouring bin of the same word between events
        if (lane % 2 == 1 && step % 5 == 4) begin
          script[lane].push_back('{1'b1, target ^ 1, bank});
        end
        script[lane].push_back('{1'b1, target, bank});
      end
      // Past saturation, with gaps
      for (int step = 0; step < 32; step++) begin
        script[lane].push_back('{1'b1, target, bank});
        script[lane].push_back('{1'b0, 0, 1'b0});
      end
    end
    play();
    check_banks();
    finish_test("saturation at 4,095", errors_before);
  endtask

  task automatic test_random();
    int errors_before;
    errors_before = errors;
    for (int segment = 0; segment < 24; segment++) begin
      traffic(1000, 20 + $urandom_range(80), 2, 1'b1);
    end
    traffic(4000, 100, 2, 1'b0);
    check_banks();
    finish_test("random traffic", errors_before);
  endtask

  // Accumulate in one bank, move to the other with events of the old one still in flight, then
  // read and clear the old bank while the new one accumulates
  task automatic test_swap();
    int errors_before;
    errors_before = errors;
    for (int round = 0; round < 4; round++) begin
      int old_bank;
      old_bank = round % 2;
      traffic(1500, 90, old_bank, round >= 2);
      traffic(4, 100, 2, round >= 2);
      traffic_stop = 1'b0;
      fork
        traffic(0, 70 + 10 * round, 1 - old_bank, round >= 2);
        begin
          wait_idle(old_bank);
          drain(old_bank, old_bank, 1'b0);
          drain(old_bank, old_bank, 1'b1);
          traffic_stop = 1'b1;
        end
      join
    end
    check_banks();
    finish_test("bank swap with events in flight", errors_before);
  endtask

  // Sequence
  initial begin
    // Events during reset and initialization must not be taken
    for (int cycle_index = 0; cycle_index < 8; cycle_index++) begin
      @(posedge clk);
      tb_valid <= LANES'($urandom);
      tb_bin   <= '0;
    end
    rst_n <= 1'b1;
    fork
      traffic(WORDS / 2, 50, 2, 1'b0);
    join
    while (!u_evt_if.init_done && init_cycles < INIT_LIMIT) begin
      @(posedge clk);
    end
    check(u_evt_if.init_done, "init_done never rose");
    tb_valid <= '0;

    test_init();
    test_hazards();
    test_bursts();
    test_saturation();
    test_random();
    test_swap();

    $display("tb_kl_hist: %0d events, %0d words read, %0d checks, %0d mismatches", taken,
             responses, checks, errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (errors != 0) begin
      $fatal(1, "tb_kl_hist: FAILED");
    end
    $finish;
  end
endmodule
