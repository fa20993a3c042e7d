// Logs and checks the read-and-clear traffic of both engines' bank ports
module kl_hist_mon
  import kl_pkg::*;
  import kl_tb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input longint unsigned edge_index,
          kl_bank_if.mon   bank0,
          kl_bank_if.mon   bank1
);

  typedef struct packed {
    logic                   valid;
    logic [LANE_W-1:0]      lane;
    logic                   bank;
    logic [WORD_ADDR_W-1:0] word;
  } request_t;

  localparam int ROUND_WORDS = LANES * WORDS;

  int          fd = 0;
  request_t    pipe          [ENGINES] [BANK_READ_LATENCY];
  bit          seen          [  BANKS] [            LANES] [WORDS];
  int          seen_count    [  BANKS];
  int unsigned rounds        [  BANKS];
  int unsigned responses = 0;

  initial begin
    string name;
    if ($value$plusargs("hist=%s", name)) begin
      fd = $fopen(name, "w");
      if (fd == 0) $fatal(1, "cannot open %s", name);
    end
    foreach (seen_count[bank]) begin
      seen_count[bank] = 0;
      rounds[bank] = 0;
    end
  end

  // Request side: every word of a draining bank is read exactly once per drain
  function automatic void take_request(int engine, request_t request);
    if ($isunknown(request.valid) || (request.valid && $isunknown(request))) begin
      report_error($sformatf(
                   "engine %0d bank request has unknown bits at edge %0d", engine, edge_index));
      return;
    end
    if (!request.valid) return;
    if (request.lane[0] != engine[0]) begin
      report_error($sformatf(
                   "engine %0d read lane %0d at edge %0d", engine, request.lane, edge_index));
    end
    if (seen[request.bank][request.lane][request.word]) begin
      report_error($sformatf(
                   "bank %0d lane %0d word %0d read twice in one drain (edge %0d)",
                   request.bank,
                   request.lane,
                   request.word,
                   edge_index
                   ));
      return;
    end
    seen[request.bank][request.lane][request.word] = 1'b1;
    seen_count[request.bank]++;
    if (seen_count[request.bank] == ROUND_WORDS) begin
      rounds[request.bank]++;
      seen_count[request.bank] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int word = 0; word < WORDS; word++) seen[request.bank][lane][word] = 1'b0;
      end
    end
  endfunction

  // Response side: exactly BANK_READ_LATENCY edges after its request
  function automatic void take_response(int engine, logic valid, logic [WORD_W-1:0] data);
    request_t request = pipe[engine][BANK_READ_LATENCY-1];
    if (valid !== request.valid) begin
      report_error($sformatf(
                   "engine %0d response valid %0b at edge %0d, request valid %0b",
                   engine,
                   valid,
                   edge_index,
                   request.valid
                   ));
      return;
    end
    if (!valid) return;
    if ($isunknown(data)) begin
      report_error($sformatf("engine %0d response data unknown at edge %0d", engine, edge_index));
    end
    responses++;
    if (fd != 0) begin
      $fwrite(fd, "hist %0d %0d %0d %0d %0d %012h\n", edge_index, engine, request.lane,
              request.bank, request.word, data);
    end
  endfunction

  function automatic void shift(int engine, request_t request);
    for (int stage = BANK_READ_LATENCY - 1; stage > 0; stage--) begin
      pipe[engine][stage] = pipe[engine][stage-1];
    end
    pipe[engine][0] = request;
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (pipe[engine, stage]) pipe[engine][stage] = '0;

      // A reset ends a drain half way
      foreach (seen_count[bank]) seen_count[bank] = 0;
      foreach (seen[bank, lane, word]) seen[bank][lane][word] = 1'b0;
    end else begin
      request_t request0;
      request_t request1;
      request0 = '{bank0.req_valid, bank0.req_lane, bank0.req_bank, bank0.req_word};
      request1 = '{bank1.req_valid, bank1.req_lane, bank1.req_bank, bank1.req_word};
      take_response(0, bank0.rsp_valid, bank0.rsp_data);
      take_response(1, bank1.rsp_valid, bank1.rsp_data);
      take_request(0, request0);
      take_request(1, request1);
      shift(0, request0);
      shift(1, request1);
    end
  end

  // Called at the end of a test: no drain may be left half done
  function automatic bit drains_complete();
    return seen_count[0] == 0 && seen_count[1] == 0;
  endfunction

  function automatic int unsigned drained_banks();
    return rounds[0] + rounds[1];
  endfunction

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
