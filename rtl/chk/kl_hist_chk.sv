// Assertions on the histogram accumulator ports
module kl_hist_chk #(
    parameter int LANES = kl_pkg::LANES,
    parameter int BINS  = kl_pkg::BINS
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [  kl_pkg::LANES-1:0]                          evt_valid,
    input logic [  kl_pkg::LANES-1:0][      kl_pkg::BIN_W-1:0] evt_bin,
    input logic [  kl_pkg::LANES-1:0]                          evt_bank,
    input logic [  kl_pkg::LANES-1:0]                          evt_ready,
    input logic [  kl_pkg::BANKS-1:0]                          pipe_busy,
    input logic                                                init_done,
    input logic [kl_pkg::ENGINES-1:0]                          req_valid,
    input logic [kl_pkg::ENGINES-1:0][     kl_pkg::LANE_W-1:0] req_lane,
    input logic [kl_pkg::ENGINES-1:0]                          req_bank,
    input logic [kl_pkg::ENGINES-1:0][kl_pkg::WORD_ADDR_W-1:0] req_word,
    input logic [kl_pkg::ENGINES-1:0]                          rsp_valid,
    input logic [kl_pkg::ENGINES-1:0][     kl_pkg::WORD_W-1:0] rsp_data,
    input logic                                                bin_saturated
);
  import kl_pkg::*;

  localparam int BANK_WORDS = BINS / BINS_PER_WORD;
  localparam int PIPE_STAGES = 3;
  localparam int INIT_COUNT_W = $clog2(BANK_WORDS) + 2;

  logic [LANES-1:0] take;
  logic [BANKS-1:0] take_bank;
  logic [INIT_COUNT_W-1:0] init_cycles;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Events taken per bank
  assign take = evt_valid[LANES-1:0] & evt_ready[LANES-1:0];

  always_comb begin
    take_bank = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (take[lane]) begin
        take_bank[evt_bank[lane]] = 1'b1;
      end
    end
  end

  // Cycles since reset, up to the end of the initial clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_cycles <= '0;
    end else if (!init_done && !(&init_cycles)) begin
      init_cycles <= init_cycles + 1'b1;
    end
  end

  // Initialization
  a_init_time :
  assert property ($rose(init_done) |-> init_cycles == INIT_COUNT_W'(BANK_WORDS));
  a_init_stays :
  assert property (init_done |=> init_done);
  a_ready_before_init :
  assert property (!init_done |-> evt_ready == '0);
  a_ready_after_init :
  assert property (init_done |-> &evt_ready[LANES-1:0]);

  // Status outputs
  a_status_known :
  assert property (!$isunknown({init_done, pipe_busy, bin_saturated, evt_ready}));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_event_known :
    assert property (take[lane] |-> !$isunknown({evt_bin[lane], evt_bank[lane]}));
    a_event_bin :
    assert property (take[lane] |-> int'(evt_bin[lane]) < BINS);
  end

  // Quiescence, with no gap after the cycle an event is taken
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_busy_after_take :
    assert property (take_bank[bank] |=> pipe_busy[bank] [* PIPE_STAGES]);
    a_busy_drains :
    assert property (!take_bank[bank] [* PIPE_STAGES] |=> !pipe_busy[bank]);
  end

  // Read and clear port
  a_engines_lanes :
  assert property (&req_valid |-> req_lane[0] != req_lane[1]);

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    a_request_init :
    assert property (req_valid[engine] |-> init_done);
    a_request_known :
    assert property (req_valid[engine] |-> !$isunknown(
        {req_lane[engine], req_bank[engine], req_word[engine]}
    ));
    a_request_lane :
    assert property (req_valid[engine] |-> int'(req_lane[engine]) < LANES);
    a_request_word :
    assert property (req_valid[engine] |-> int'(req_word[engine]) < BANK_WORDS);
    a_request_idle_bank :
    assert property (req_valid[engine] |-> !pipe_busy[req_bank[engine]]);
    a_request_no_take :
    assert property (req_valid[engine] |-> !take_bank[req_bank[engine]]);
    // The zero is written one cycle after the read, so the same word must not be read again then
    a_request_repeat :
    assert property (req_valid[engine] |=> !(req_valid[engine] && req_lane[engine] == $past(
        req_lane[engine]
    ) && req_bank[engine] == $past(
        req_bank[engine]
    ) && req_word[engine] == $past(
        req_word[engine]
    )));
    a_response_latency :
    assert property (req_valid[engine] |-> ##BANK_READ_LATENCY rsp_valid[engine]);
    a_response_request :
    assert property (rsp_valid[engine] |-> $past(req_valid[engine], BANK_READ_LATENCY));
    a_response_known :
    assert property (rsp_valid[engine] |-> !$isunknown(rsp_data[engine]));
  end

  // Watched words: one word per lane and bank, followed from the events taken, must read back
  // with exactly the counts taken since its last read-and-clear, which also shows that the word
  // was zero when its bank started to accumulate again. The simulation form of the proofs.
  localparam int WATCH_BASE = 100 % BANK_WORDS;
  localparam int WATCH_STEP = 37;

  logic [LANES-1:0][BANKS-1:0][BINS_PER_WORD-1:0][CNT_W-1:0] watch_count;
  logic [ENGINES-1:0][BANK_READ_LATENCY-1:0] watch_read;
  logic [ENGINES-1:0][BANK_READ_LATENCY-1:0][LANE_W-1:0] watch_lane;
  logic [ENGINES-1:0][BANK_READ_LATENCY-1:0] watch_bank;

  function automatic logic [WORD_ADDR_W-1:0] watched_word(int lane);
    return WORD_ADDR_W'((WATCH_BASE + WATCH_STEP * lane) % BANK_WORDS);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_count <= '0;
      watch_read  <= '0;
      watch_lane  <= '0;
      watch_bank  <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (take[lane] && evt_bin[lane][BIN_W-1:2] == watched_word(lane)) begin
          if (watch_count[lane][evt_bank[lane]][evt_bin[lane][1:0]] != CNT_MAX) begin
            watch_count[lane][evt_bank[lane]][evt_bin[lane][1:0]] <=
                watch_count[lane][evt_bank[lane]][evt_bin[lane][1:0]] + 1'b1;
          end
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        watch_read[engine] <= {
          watch_read[engine][BANK_READ_LATENCY-2:0],
          req_valid[engine] && req_word[engine] == watched_word(int'(req_lane[engine]))
        };
        watch_lane[engine] <= {watch_lane[engine][BANK_READ_LATENCY-2:0], req_lane[engine]};
        watch_bank[engine] <= {watch_bank[engine][BANK_READ_LATENCY-2:0], req_bank[engine]};
        if (watch_read[engine][BANK_READ_LATENCY-1]) begin
          watch_count[watch_lane[engine][BANK_READ_LATENCY-1]][watch_bank[engine][BANK_READ_LATENCY-1]]
              <= '0;
        end
      end
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_watch
    a_watched_word :
    assert property (watch_read[engine][BANK_READ_LATENCY-1] |-> rsp_data[engine] == WORD_W'(
        watch_count[watch_lane[engine][BANK_READ_LATENCY-1]][watch_bank[engine][BANK_READ_LATENCY-1]]
    ));
  end
endmodule
