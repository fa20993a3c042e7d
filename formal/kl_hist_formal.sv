// Formal harness of the accumulator at two lanes and sixteen bins. The solver picks a watched bin,
// and we count its events since the last read-and-clear of its word: the RAM must hold that count
// whenever the bank is quiet, every read must return it, and a cleared word must read zero until
// its next event. With SUM_CHECK set, the whole bank is also summed against the events taken.
module kl_hist_formal #(
    parameter  bit SUM_CHECK  = 1'b0,
    localparam int LANES      = 2,
    localparam int BINS       = 16,
    localparam int LANE_SEL_W = 1,
    localparam int BIN_ADDR_W = $clog2(BINS),
    localparam int ADDR_W     = BIN_ADDR_W - 2,
    localparam int ENGINES    = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [     LANES-1:0]                 evt_valid,
    input logic [     LANES-1:0][BIN_ADDR_W-1:0] evt_bin,
    input logic [     LANES-1:0]                 evt_bank,
    input logic [   ENGINES-1:0]                 req_valid,
    input logic [   ENGINES-1:0][LANE_SEL_W-1:0] req_lane,
    input logic [   ENGINES-1:0]                 req_bank,
    input logic [   ENGINES-1:0][    ADDR_W-1:0] req_word,
    input logic [LANE_SEL_W-1:0]                 watch_lane,
    input logic                                  watch_bank,
    input logic [BIN_ADDR_W-1:0]                 watch_bin
);
  import kl_pkg::*;

  localparam int BANK_WORDS = BINS / BINS_PER_WORD;
  localparam int SUM_W = CNT_W + BIN_ADDR_W + 1;

  logic                                                  bin_saturated;
  logic [     LANES-1:0]                                 take;
  logic [     BANKS-1:0]                                 take_bank;
  logic [   ENGINES-1:0]                                 rsp_valid;
  logic [   ENGINES-1:0][    WORD_W-1:0]                 rsp_data;

  // Previous cycle
  logic                                                  started = 1'b0;
  logic [   ENGINES-1:0]                                 last_valid;
  logic [   ENGINES-1:0][LANE_SEL_W-1:0]                 last_lane;
  logic [   ENGINES-1:0]                                 last_bank;
  logic [   ENGINES-1:0][    ADDR_W-1:0]                 last_word;
  logic [LANE_SEL_W-1:0]                                 last_watch_lane;
  logic                                                  last_watch_bank;
  logic [BIN_ADDR_W-1:0]                                 last_watch_bin;

  // Watched bin and word
  logic [    ADDR_W-1:0]                                 watch_word;
  logic                                                  watch_take;
  logic                                                  word_take;
  logic [   ENGINES-1:0]                                 watch_read;
  logic [     CNT_W-1:0]                                 watch_count;
  logic                                                  word_clean;
  logic [   ENGINES-1:0][           1:0]                 read_watch;
  logic [   ENGINES-1:0][           1:0]                 read_clean;
  logic [   ENGINES-1:0][           1:0]                 read_valid;
  logic [   ENGINES-1:0][           1:0][     CNT_W-1:0] read_count;
  logic [   ENGINES-1:0][           1:0][LANE_SEL_W-1:0] read_lane;
  logic [   ENGINES-1:0][           1:0]                 read_bank;

  // Watched bin in the RAM
  logic [BANK_WORDS-1:0][    WORD_W-1:0]                 ram_words              [LANES][BANKS];
  logic [    WORD_W-1:0]                                 ram_word               [LANES][BANKS];
  logic [     CNT_W-1:0]                                 ram_count;
  logic                                                  clearing;

  // Watched lane internals
  logic [     LANES-1:0]                                 lane_read_valid;
  logic [     LANES-1:0]                                 lane_read_bank;
  logic [     LANES-1:0][    ADDR_W-1:0]                 lane_read_word;
  logic [     LANES-1:0][           1:0]                 lane_read_field;
  logic [     LANES-1:0]                                 lane_modify_valid;
  logic [     LANES-1:0]                                 lane_modify_bank;
  logic [     LANES-1:0][    ADDR_W-1:0]                 lane_modify_word;
  logic [     LANES-1:0][           1:0]                 lane_modify_field;
  logic [     LANES-1:0]                                 lane_modify_from_write;
  logic [     LANES-1:0]                                 lane_modify_from_held;
  logic [     LANES-1:0]                                 lane_write_valid;
  logic [     LANES-1:0]                                 lane_write_bank;
  logic [     LANES-1:0][    ADDR_W-1:0]                 lane_write_word;
  logic [     LANES-1:0][    WORD_W-1:0]                 lane_write_data;
  logic [     LANES-1:0]                                 lane_clear_valid;
  logic [     LANES-1:0]                                 lane_clear_bank;
  logic [     LANES-1:0][    ADDR_W-1:0]                 lane_clear_word;
  logic                                                  read_hit;
  logic                                                  modify_hit;
  logic                                                  read_word_hit;
  logic                                                  modify_word_hit;
  logic                                                  write_hit;
  logic                                                  clear_hit;
  logic [    WORD_W-1:0]                                 newest_word;
  logic [     CNT_W-1:0]                                 newest_count;
  logic [       CNT_W:0]                                 pending_total;
  logic [     CNT_W-1:0]                                 expected_count;

  kl_evt_if u_evt_if ();
  kl_bank_if u_bank0_if ();
  kl_bank_if u_bank1_if ();

  kl_hist #(
      .LANES(LANES),
      .BINS (BINS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .evt          (u_evt_if),
      .bank0        (u_bank0_if),
      .bank1        (u_bank1_if),
      .bin_saturated(bin_saturated)
  );

  // Inputs, unused lanes and upper bits held at zero
  always_comb begin
    u_evt_if.valid = '0;
    u_evt_if.bin   = '0;
    u_evt_if.bank  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      u_evt_if.valid[lane] = evt_valid[lane];
      u_evt_if.bin[lane]   = BIN_W'(evt_bin[lane]);
      u_evt_if.bank[lane]  = evt_bank[lane];
    end
  end

  assign u_bank0_if.req_valid = req_valid[0];
  assign u_bank0_if.req_lane = LANE_W'(req_lane[0]);
  assign u_bank0_if.req_bank = req_bank[0];
  assign u_bank0_if.req_word = WORD_ADDR_W'(req_word[0]);
  assign u_bank1_if.req_valid = req_valid[1];
  assign u_bank1_if.req_lane = LANE_W'(req_lane[1]);
  assign u_bank1_if.req_bank = req_bank[1];
  assign u_bank1_if.req_word = WORD_ADDR_W'(req_word[1]);
  assign rsp_valid = {u_bank1_if.rsp_valid, u_bank0_if.rsp_valid};
  assign rsp_data = {u_bank1_if.rsp_data, u_bank0_if.rsp_data};

  assign take = evt_valid & u_evt_if.ready[LANES-1:0];

  always_comb begin
    take_bank = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (take[lane]) begin
        take_bank[evt_bank[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    started         <= 1'b1;
    last_watch_lane <= watch_lane;
    last_watch_bank <= watch_bank;
    last_watch_bin  <= watch_bin;
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      last_valid <= req_valid;
    end
    last_lane <= req_lane;
    last_bank <= req_bank;
    last_word <= req_word;
  end

  // Environment: reset in the first cycle only, a fixed watched bin, and requests as the frame
  // sequencer and the engines make them
  always_comb begin
    assume (rst_n == started);
    if (started) begin
      assume (watch_lane == last_watch_lane);
      assume (watch_bank == last_watch_bank);
      assume (watch_bin == last_watch_bin);
    end
    if (&req_valid) begin
      assume (req_lane[0] != req_lane[1]);
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (req_valid[engine]) begin
        assume (u_evt_if.init_done);
        assume (!u_evt_if.pipe_busy[req_bank[engine]]);
        assume (!take_bank[req_bank[engine]]);
        for (int other = 0; other < ENGINES; other++) begin
          assume (!(last_valid[other] && (last_lane[other] == req_lane[engine])
              && (last_bank[other] == req_bank[engine]) && (last_word[other] == req_word[engine])));
        end
      end
    end
  end

  // Watched bin count, cleared by a read of its word
  assign watch_word = watch_bin[BIN_ADDR_W-1:2];
  assign word_take = take[watch_lane] && (evt_bank[watch_lane] == watch_bank)
      && (evt_bin[watch_lane][BIN_ADDR_W-1:2] == watch_word);
  assign watch_take = word_take && (evt_bin[watch_lane][1:0] == watch_bin[1:0]);

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_watch
    assign watch_read[engine] = req_valid[engine] && (req_lane[engine] == watch_lane)
        && (req_bank[engine] == watch_bank) && (req_word[engine] == watch_word);
  end

  // The initial clear leaves every word clean
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_count <= '0;
      word_clean  <= 1'b1;
    end else begin
      if (|watch_read) begin
        watch_count <= '0;
      end else if (watch_take && (watch_count != CNT_MAX)) begin
        watch_count <= watch_count + 1'b1;
      end
      if (|watch_read) begin
        word_clean <= 1'b1;
      end else if (word_take) begin
        word_clean <= 1'b0;
      end
    end
  end

  // Reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_watch <= '0;
      read_clean <= '0;
      read_valid <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        read_watch[engine] <= {read_watch[engine][0], watch_read[engine]};
        read_clean[engine] <= {read_clean[engine][0], watch_read[engine] && word_clean};
        read_valid[engine] <= {read_valid[engine][0], req_valid[engine]};
      end
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      read_count[engine] <= {read_count[engine][0], watch_count};
      read_lane[engine]  <= {read_lane[engine][0], req_lane[engine]};
      read_bank[engine]  <= {read_bank[engine][0], req_bank[engine]};
    end
  end

  // A read returns the events counted since the last read of its word
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (started && rsp_valid[engine] && read_watch[engine][1]) begin
        assert (rsp_data[engine][watch_bin[1:0]*CNT_W+:CNT_W] == read_count[engine][1]);
      end
    end
  end

  // A word read and cleared reads zero until its next event
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (started && rsp_valid[engine] && read_clean[engine][1]) begin
        assert (rsp_data[engine] == '0);
      end
    end
  end

  // Response timing
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (started) begin
        assert (rsp_valid[engine] == read_valid[engine][1]);
      end
    end
  end

  // Whenever the bank is quiet, the watched bin in the RAM holds the events counted, and a clean
  // word is zero
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar word = 0; word < BANK_WORDS; word++) begin : g_word
        assign ram_words[lane][bank][word] = u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.g_flop.mem[word];
      end
      assign ram_word[lane][bank] = ram_words[lane][bank][watch_word];
    end
  end

  assign ram_count = ram_word[watch_lane][watch_bank][watch_bin[1:0]*CNT_W+:CNT_W];

  always_comb begin
    clearing = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      clearing |= read_watch[engine][0];
    end
    if (started && u_evt_if.init_done && !u_evt_if.pipe_busy[watch_bank] && !clearing) begin
      assert (ram_count == watch_count);
      if (word_clean) begin
        assert (ram_word[watch_lane][watch_bank] == '0);
      end
    end
  end

  // Invariants that make the proof inductive. The watched count is the newest value of the bin
  // in the write stage or the RAM plus the events still in the read and modify stages.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe
    assign lane_read_valid[lane]   = u_dut.g_lane[lane].u_lane.read_valid;
    assign lane_read_bank[lane]    = u_dut.g_lane[lane].u_lane.read_bank;
    assign lane_read_word[lane]    = u_dut.g_lane[lane].u_lane.read_word;
    assign lane_read_field[lane]   = u_dut.g_lane[lane].u_lane.read_field;
    assign lane_modify_valid[lane] = u_dut.g_lane[lane].u_lane.modify_valid;
    assign lane_modify_bank[lane]  = u_dut.g_lane[lane].u_lane.modify_bank;
    assign lane_modify_word[lane]  = u_dut.g_lane[lane].u_lane.modify_word;
    assign lane_modify_field[lane] = u_dut.g_lane[lane].u_lane.modify_field;
    assign lane_modify_from_write[lane] = u_dut.g_lane[lane].u_lane.modify_from_write;
    assign lane_modify_from_held[lane] = u_dut.g_lane[lane].u_lane.modify_from_held;
    assign lane_write_valid[lane]  = u_dut.g_lane[lane].u_lane.write_valid;
    assign lane_write_bank[lane]   = u_dut.g_lane[lane].u_lane.write_bank;
    assign lane_write_word[lane]   = u_dut.g_lane[lane].u_lane.write_word;
    assign lane_write_data[lane]   = u_dut.g_lane[lane].u_lane.write_data;
    assign lane_clear_valid[lane]  = u_dut.g_lane[lane].u_lane.clear_valid_q;
    assign lane_clear_bank[lane]   = u_dut.g_lane[lane].u_lane.clear_bank_q;
    assign lane_clear_word[lane]   = u_dut.g_lane[lane].u_lane.clear_word_q;
  end

  assign read_word_hit = lane_read_valid[watch_lane] && (lane_read_bank[watch_lane] == watch_bank)
      && (lane_read_word[watch_lane] == watch_word);
  assign read_hit = read_word_hit && (lane_read_field[watch_lane] == watch_bin[1:0]);
  assign modify_word_hit = lane_modify_valid[watch_lane]
      && (lane_modify_bank[watch_lane] == watch_bank) && (lane_modify_word[watch_lane] == watch_word);
  assign modify_hit = modify_word_hit && (lane_modify_field[watch_lane] == watch_bin[1:0]);
  assign write_hit = lane_write_valid[watch_lane] && (lane_write_bank[watch_lane] == watch_bank)
      && (lane_write_word[watch_lane] == watch_word);
  assign clear_hit = lane_clear_valid[watch_lane] && (lane_clear_bank[watch_lane] == watch_bank)
      && (lane_clear_word[watch_lane] == watch_word);

  always_comb begin
    if (clear_hit) begin
      newest_word = '0;
    end else if (write_hit) begin
      newest_word = lane_write_data[watch_lane];
    end else begin
      newest_word = ram_word[watch_lane][watch_bank];
    end
    newest_count   = newest_word[watch_bin[1:0]*CNT_W+:CNT_W];
    pending_total  = {1'b0, newest_count} + (CNT_W + 1)'(read_hit) + (CNT_W + 1)'(modify_hit);
    expected_count = (pending_total > (CNT_W + 1)'(CNT_MAX)) ? CNT_MAX : pending_total[CNT_W-1:0];
  end

  always_comb begin
    if (started) begin
      if (u_evt_if.init_done) begin
        assert (watch_count == expected_count);
        assert (clear_hit == (|{read_watch[1][0], read_watch[0][0]}));
        if (word_clean) begin
          assert (newest_word == '0);
          assert (!read_word_hit && !modify_word_hit);
        end
      end else begin
        assert (watch_count == '0);
        assert (word_clean);
        assert (u_evt_if.pipe_busy == '0);
        assert (!lane_clear_valid[watch_lane]);
        assert (read_valid == '0);
        if (watch_word < u_dut.init_word) begin
          assert (ram_word[watch_lane][watch_bank] == '0);
        end
      end
    end
  end

  // Reachability of the interesting cases
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (started && rsp_valid[engine] && read_watch[engine][1]) begin
        cover (read_count[engine][1] == CNT_W'(3));
      end
      if (started) begin
        cover (rsp_valid[engine] && read_clean[engine][1] && (watch_count != '0));
      end
    end
    if (started) begin
      cover (modify_hit && lane_modify_from_held[watch_lane]);
      cover (modify_hit && lane_modify_from_write[watch_lane]);
    end
  end

  // Bank total, checked directly against the RAM whenever the watched lane and bank are quiet.
  // The sum of sixteen bins is hard for the solvers, so this check runs in its own bounded task.
  if (SUM_CHECK) begin : g_sum
    logic [SUM_W-1:0] bank_taken;
    logic [SUM_W-1:0] bank_read_out;
    logic [SUM_W-1:0] bank_sum;
    logic             bank_reading;

    always_comb begin
      bank_read_out = '0;
      bank_reading  = 1'b0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (rsp_valid[engine] && (read_lane[engine][1] == watch_lane)
            && (read_bank[engine][1] == watch_bank)) begin
          for (int field = 0; field < BINS_PER_WORD; field++) begin
            bank_read_out += SUM_W'(rsp_data[engine][field*CNT_W+:CNT_W]);
          end
        end
        if (req_valid[engine] && (req_lane[engine] == watch_lane)
            && (req_bank[engine] == watch_bank)) begin
          bank_reading = 1'b1;
        end
        for (int stage = 0; stage < 2; stage++) begin
          if (read_valid[engine][stage] && (read_lane[engine][stage] == watch_lane)
              && (read_bank[engine][stage] == watch_bank)) begin
            bank_reading = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_taken <= '0;
      end else begin
        bank_taken <= bank_taken + SUM_W'(take[watch_lane] && (evt_bank[watch_lane] == watch_bank))
            - bank_read_out;
      end
    end

    always_comb begin
      bank_sum = '0;
      for (int word = 0; word < BANK_WORDS; word++) begin
        for (int field = 0; field < BINS_PER_WORD; field++) begin
          bank_sum += SUM_W'(ram_words[watch_lane][watch_bank][word][field*CNT_W+:CNT_W]);
        end
      end
    end

    // Depths that the bounded check reaches stay far below 4,095 events
    always_comb begin
      if (started && u_evt_if.init_done && !u_evt_if.pipe_busy[watch_bank] && !bank_reading) begin
        assert (bank_sum == bank_taken);
      end
    end
  end
endmodule
