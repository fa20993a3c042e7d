// Histogram accumulator: one read-modify-write lane per pixel, two banks per lane.
// After reset every word of both banks of every lane is written with zero, and only then are
// events taken. From there on ready stays high. The two pixel engines read and clear words of the
// idle bank through their own ports, each in a different lane, with a fixed latency of two cycles.
module kl_hist #(
    parameter int LANES = kl_pkg::LANES,
    parameter int BINS  = kl_pkg::BINS
) (
    input  logic          clk,
    input  logic          rst_n,
           kl_evt_if.dst  evt,
           kl_bank_if.mem bank0,
           kl_bank_if.mem bank1,
    output logic          bin_saturated
);
  import kl_pkg::*;

  localparam int BANK_WORDS = BINS / BINS_PER_WORD;
  localparam int ADDR_W = $clog2(BANK_WORDS);
  localparam int BIN_ADDR_W = $clog2(BINS);

  // Initial clear
  logic                           init_done;
  logic [ ADDR_W-1:0]             init_word;

  // Engine ports as arrays
  logic [ENGINES-1:0]             req_valid;
  logic [ENGINES-1:0][LANE_W-1:0] req_lane;
  logic [ENGINES-1:0]             req_bank;
  logic [ENGINES-1:0][ADDR_W-1:0] req_word;
  logic [ENGINES-1:0]             pending_valid;
  logic [ENGINES-1:0][LANE_W-1:0] pending_lane;
  logic [ENGINES-1:0]             rsp_valid;
  logic [ENGINES-1:0][WORD_W-1:0] rsp_data;

  // Lane signals
  logic [  LANES-1:0]             lane_valid;
  logic [  LANES-1:0][ BANKS-1:0] lane_busy;
  logic [  LANES-1:0]             lane_saturated;
  logic [  LANES-1:0]             lane_clear_valid;
  logic [  LANES-1:0]             lane_clear_bank;
  logic [  LANES-1:0][ADDR_W-1:0] lane_clear_word;
  logic [ WORD_W-1:0]             lane_clear_data  [LANES];
  logic [  BANKS-1:0]             busy;

  // Initial clear sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_word <= '0;
    end else if (!init_done) begin
      init_word <= init_word + 1'b1;
      if (init_word == ADDR_W'(BANK_WORDS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign evt.init_done = init_done;
  assign evt.ready = {LANES{init_done}};

  // Engine requests
  assign req_valid = {bank1.req_valid, bank0.req_valid};
  assign req_lane = {bank1.req_lane, bank0.req_lane};
  assign req_bank = {bank1.req_bank, bank0.req_bank};
  assign req_word = {bank1.req_word[ADDR_W-1:0], bank0.req_word[ADDR_W-1:0]};

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [ENGINES-1:0] hit;

    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_hit
      assign hit[engine] = req_valid[engine] && (req_lane[engine] == LANE_W'(lane));
    end

    assign lane_valid[lane] = evt.valid[lane] && init_done;
    assign lane_clear_valid[lane] = |hit;
    assign lane_clear_bank[lane] = hit[1] ? req_bank[1] : req_bank[0];
    assign lane_clear_word[lane] = hit[1] ? req_word[1] : req_word[0];

    kl_hist_lane #(
        .BINS(BINS)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .evt_valid  (lane_valid[lane]),
        .evt_bin    (evt.bin[lane][BIN_ADDR_W-1:0]),
        .evt_bank   (evt.bank[lane]),
        .busy       (lane_busy[lane]),
        .saturated  (lane_saturated[lane]),
        .init_valid (!init_done),
        .init_word  (init_word),
        .clear_valid(lane_clear_valid[lane]),
        .clear_bank (lane_clear_bank[lane]),
        .clear_word (lane_clear_word[lane]),
        .clear_data (lane_clear_data[lane])
    );
  end

  // Quiescence per bank
  always_comb begin
    busy = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      busy |= lane_busy[lane];
    end
  end

  assign evt.pipe_busy = busy;
  assign bin_saturated = |lane_saturated;

  // Read and clear responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
      rsp_valid     <= '0;
    end else begin
      pending_valid <= req_valid;
      rsp_valid     <= pending_valid;
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    always_ff @(posedge clk) begin
      if (req_valid[engine]) begin
        pending_lane[engine] <= req_lane[engine];
      end
      if (pending_valid[engine]) begin
        rsp_data[engine] <= lane_clear_data[pending_lane[engine]];
      end
    end
  end

  assign bank0.rsp_valid = rsp_valid[0];
  assign bank0.rsp_data  = rsp_data[0];
  assign bank1.rsp_valid = rsp_valid[1];
  assign bank1.rsp_data  = rsp_data[1];
endmodule
