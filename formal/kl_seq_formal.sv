// Formal harness of the frame sequencer and its token queue. The formatter is abstract: it takes
// tokens from the head as the interface specification describes, writes a frame's records at any
// pace and pops a bank frame's token with its last record. The tracker opens a frame one cycle
// after a strobe, and only if open_allowed was high then. We keep our own account of frames,
// banks, jobs and reads, and check the sequencer against it: frames are reported once each and in
// the order they opened, a run never holds more than RUN_MAX frames, a bank is opened again only
// after it was read, cleared and popped, and the bank steps take one cycle each.
module kl_seq_formal
  import kl_pkg::*;
#(
    parameter int FRAME_RECORDS = LANES,
    parameter bit INVARIANTS    = 1'b1,
    parameter int RUN_MAX       = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               strobe,
    input logic               close,
    input logic [  BANKS-1:0] pipe_busy,
    input logic [  BANKS-1:0] ingest_busy,
    input logic [ENGINES-1:0] job_ready,
    input logic [ENGINES-1:0] read_done,
    input logic               format_go,
    input logic               record_write
);

  localparam int JOBS_PER_ENGINE = LANES / ENGINES;
  localparam int JOB_W = $clog2(JOBS_PER_ENGINE);
  localparam int JOB_COUNT_W = $clog2(JOBS_PER_ENGINE + 1);
  localparam int READS_W = $clog2(LANES + 1);
  localparam int RECORD_W = $clog2(FRAME_RECORDS);
  localparam int PTR_W = $clog2(TOKEN_DEPTH);

  // Our frame counts are 16 bits like the frame number, so the frames waiting in the queue must
  // stay below 65,536 for the account to tell them apart. Three runs and two bank frames do at a
  // small RUN_MAX.
  localparam int QUEUED_FRAMES_MAX = 3 * RUN_MAX + BANKS;

  if (QUEUED_FRAMES_MAX >= 2 ** FRAME_W) begin : g_run_max_too_large
    $error("RUN_MAX %0d lets the queue hold more frames than the account can count", RUN_MAX);
  end

  // Cycles from the conditions of a bank step to its new state, the bound in the specification
  localparam int STEP_CYCLES = 1;

  logic started = 1'b0;

  // Sequencer ports
  kl_ctrl_if u_ctrl_if ();
  kl_frame_if u_frame_if ();
  kl_evt_if u_evt_if ();
  kl_proc_if u_proc_if ();
  kl_job_if u_job0_if ();
  kl_job_if u_job1_if ();
  kl_token_if u_token_if ();
  kl_stat_if u_stat_if ();

  logic                                         open;
  logic                                         strobe_q;
  logic                                         allowed_q;
  logic                                         tail_open_run;
  logic      [    FRAME_W-1:0]                  tail_opened;
  logic                                         tail_full;
  logic                                         blocked_q;
  logic                                         open_with_bank;
  logic      [    ENGINES-1:0]                  job_valid;
  logic      [    ENGINES-1:0]                  job_take;
  logic      [    ENGINES-1:0]                  job_bank;
  logic      [    ENGINES-1:0][     LANE_W-1:0] job_pixel;
  kl_token_t                                    head;
  logic                                         head_bank;
  logic                                         head_run;

  // Formatter
  logic                                         writing_q;
  logic                                         writing_bank_q;
  logic      [   RECORD_W-1:0]                  record_q;
  logic                                         frame_end;
  logic                                         between;
  logic                                         run_pending;
  logic                                         run_done;
  logic                                         bank_ready;
  logic                                         format_take;
  logic                                         format_pop;
  logic                                         bank_start;
  logic                                         report;
  logic      [    FRAME_W-1:0]                  report_frame;

  // Our account of frames and banks
  logic      [    FRAME_W-1:0]                  opened_q;
  logic      [    FRAME_W-1:0]                  reported_q;
  logic                                         frame_open_q;
  logic                                         open_has_bank_q;
  logic                                         open_bank_q;
  logic      [      BANKS-1:0]                  held_q;
  logic      [      BANKS-1:0]                  closed_q;
  logic      [      BANKS-1:0]                  drain_seen_q;
  logic      [      BANKS-1:0]                  popped_q;
  logic      [      BANKS-1:0]                  used_q;
  logic      [    FRAME_W-1:0]                  bank_frame_q    [      BANKS];
  logic      [      LANES-1:0]                  lanes_taken_q   [      BANKS];
  logic      [    READS_W-1:0]                  lanes_read_q    [      BANKS];
  logic                                         older_q;
  logic      [    ENGINES-1:0][JOB_COUNT_W-1:0] jobs_q;
  logic      [    ENGINES-1:0][JOB_COUNT_W-1:0] reads_q;
  logic      [      BANKS-1:0]                  draining;
  logic      [      BANKS-1:0]                  complete;
  logic      [      BANKS-1:0]                  start_due;
  logic      [STEP_CYCLES-1:0]                  complete_line   [      BANKS];
  logic      [STEP_CYCLES-1:0]                  start_due_line  [      BANKS];
  logic      [      BANKS-1:0]                  complete_q;
  logic      [      BANKS-1:0]                  start_due_q;
  logic      [      LANES-1:0]                  lanes_expected;

  // Sequencer state
  logic      [            1:0]                  bank_state      [      BANKS];
  kl_token_t                                    entry           [TOKEN_DEPTH];
  logic      [      PTR_W-1:0]                  head_ptr;
  logic      [      PTR_W-1:0]                  write_ptr;
  logic      [  TOKEN_DEPTH:0]                  count;
  logic      [      PTR_W-1:0]                  place           [TOKEN_DEPTH];
  logic      [TOKEN_DEPTH-1:0]                  live;
  logic      [TOKEN_DEPTH-1:0]                  tail;
  logic      [    FRAME_W-1:0]                  next_frame      [TOKEN_DEPTH];
  logic      [            2:0]                  bank_tokens     [      BANKS];

  kl_frame_seq #(
      .RUN_MAX(RUN_MAX)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctrl (u_ctrl_if),
      .frame(u_frame_if),
      .evt  (u_evt_if),
      .proc (u_proc_if),
      .job0 (u_job0_if),
      .job1 (u_job1_if),
      .token(u_token_if),
      .stat (u_stat_if)
  );

  // Inputs. Parameters, flags and drop totals are held at zero, because no property reads them.
  assign u_ctrl_if.enable = 1'b1;
  assign u_ctrl_if.shadow = '0;
  assign u_frame_if.open = open;
  assign u_frame_if.open_param = '0;
  assign u_frame_if.open_first = 1'b0;
  assign u_frame_if.close = close;
  assign u_frame_if.close_span = '0;
  assign u_frame_if.close_flags = '0;
  assign u_frame_if.close_drops = '0;
  assign u_frame_if.close_hot = '0;
  assign u_frame_if.frame_open = frame_open_q;
  assign u_frame_if.ingest_busy = ingest_busy;
  assign u_evt_if.valid = '0;
  assign u_evt_if.bin = '0;
  assign u_evt_if.bank = '0;
  assign u_evt_if.ready = '0;
  assign u_evt_if.pipe_busy = pipe_busy;
  assign u_evt_if.init_done = 1'b1;
  assign u_job0_if.ready = job_ready[0];
  assign u_job1_if.ready = job_ready[1];
  assign u_job0_if.read_done = read_done[0];
  assign u_job1_if.read_done = read_done[1];
  assign u_token_if.run_take = format_take;
  assign u_token_if.pop = format_pop;

  assign open_with_bank = open && u_frame_if.free_valid;
  assign job_valid = {u_job1_if.valid, u_job0_if.valid};
  assign job_take = job_valid & job_ready;
  assign job_bank = {u_job1_if.bank, u_job0_if.bank};
  assign job_pixel = {u_job1_if.pixel, u_job0_if.pixel};
  assign head = u_token_if.head;
  assign head_bank = u_token_if.head_valid && (head.kind == TOKEN_BANK);
  assign head_run = u_token_if.head_valid && (head.kind == TOKEN_RUN);

  // Sequencer state
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_state
    assign bank_state[bank] = u_dut.bank_state_q[bank];
  end

  for (genvar index = 0; index < TOKEN_DEPTH; index++) begin : g_entry
    assign entry[index] = u_dut.u_token_queue.entry_q[index];
  end

  assign head_ptr = u_dut.u_token_queue.head_ptr_q;
  assign write_ptr = u_dut.u_token_queue.write_ptr_q;
  assign count = u_dut.u_token_queue.count_q;

  // Formatter, acting between frames as the record formatter does
  assign frame_end = writing_q && record_write && (record_q == RECORD_W'(FRAME_RECORDS - 1));
  assign between = !writing_q || (frame_end && !writing_bank_q);
  assign run_pending = head_run && (head.run_emitted != head.run_closed);
  assign run_done = head_run && head.run_ended && (head.run_emitted == head.run_opened);
  assign bank_ready = head_bank && u_proc_if.active && (u_proc_if.bank == head.bank);
  assign format_take = started && format_go && between && run_pending;
  assign bank_start = started && format_go && between && bank_ready;
  assign format_pop = (started && format_go && between && run_done) || (writing_bank_q && frame_end);
  assign report = format_take || bank_start;
  assign report_frame = head.frame + (format_take ? head.run_emitted : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing_q      <= 1'b0;
      writing_bank_q <= 1'b0;
      record_q       <= '0;
    end else begin
      if (writing_q && record_write) begin
        record_q <= record_q + 1'b1;
      end
      if (report) begin
        writing_q      <= 1'b1;
        writing_bank_q <= bank_start;
      end else if (frame_end) begin
        writing_q      <= 1'b0;
        writing_bank_q <= 1'b0;
      end
    end
  end

  // Environment: reset in the first cycle only, the tracker's opens and closes, and engines that
  // report a lane read only for a job they have taken. A strobe is one that would open a frame,
  // and the tracker passes it on as an open in the next cycle if open_allowed was high.
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q  <= 1'b0;
      allowed_q <= 1'b0;
    end else begin
      strobe_q  <= strobe;
      allowed_q <= u_frame_if.open_allowed;
    end
  end

  assign open = strobe_q && allowed_q;

  always_comb begin
    assume (rst_n == started);
    if (close) begin
      assume (frame_open_q);
    end
    if (open) begin
      assume (!frame_open_q || close);
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (read_done[engine]) begin
        assume (reads_q[engine] < jobs_q[engine]);
      end
    end
  end

  // Frames opened, reported and open now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_q        <= '0;
      reported_q      <= '0;
      frame_open_q    <= 1'b0;
      open_has_bank_q <= 1'b0;
      open_bank_q     <= 1'b0;
    end else begin
      if (open) begin
        opened_q        <= opened_q + 1'b1;
        frame_open_q    <= 1'b1;
        open_has_bank_q <= u_frame_if.free_valid;
        open_bank_q     <= u_frame_if.free_bank;
      end else if (close) begin
        frame_open_q <= 1'b0;
      end
      if (report) begin
        reported_q <= reported_q + 1'b1;
      end
    end
  end

  // Banks: held from the open of a frame until pass 1 has read every lane and the formatter has
  // popped the token
  assign lanes_expected = {LANES{1'b1}};

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign draining[bank] = held_q[bank]
        && (drain_seen_q[bank] || (u_proc_if.start && (u_proc_if.bank == 1'(bank))));
    assign complete[bank] = held_q[bank] && drain_seen_q[bank] && popped_q[bank]
        && (lanes_taken_q[bank] == lanes_expected) && (lanes_read_q[bank] == READS_W'(LANES));
    assign start_due[bank] = held_q[bank] && closed_q[bank] && !draining[bank]
        && (older_q == 1'(bank)) && !pipe_busy[bank] && !ingest_busy[bank];
    assign complete_q[bank] = complete_line[bank][STEP_CYCLES-1];
    assign start_due_q[bank] = start_due_line[bank][STEP_CYCLES-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[bank]         <= 1'b0;
        closed_q[bank]       <= 1'b0;
        drain_seen_q[bank]   <= 1'b0;
        popped_q[bank]       <= 1'b0;
        used_q[bank]         <= 1'b0;
        bank_frame_q[bank]   <= '0;
        lanes_taken_q[bank]  <= '0;
        lanes_read_q[bank]   <= '0;
        complete_line[bank]  <= '0;
        start_due_line[bank] <= '0;
      end else begin
        complete_line[bank]  <= STEP_CYCLES'({complete_line[bank], complete[bank]});
        start_due_line[bank] <= STEP_CYCLES'({start_due_line[bank], start_due[bank]});
        if (open_with_bank && (u_frame_if.free_bank == 1'(bank))) begin
          held_q[bank]        <= 1'b1;
          closed_q[bank]      <= 1'b0;
          drain_seen_q[bank]  <= 1'b0;
          popped_q[bank]      <= 1'b0;
          used_q[bank]        <= 1'b1;
          bank_frame_q[bank]  <= opened_q;
          lanes_taken_q[bank] <= '0;
          lanes_read_q[bank]  <= '0;
        end else begin
          if (complete[bank]) begin
            held_q[bank] <= 1'b0;
          end
          if (close && open_has_bank_q && (open_bank_q == 1'(bank))) begin
            closed_q[bank] <= 1'b1;
          end
          if (u_proc_if.start && (u_proc_if.bank == 1'(bank))) begin
            drain_seen_q[bank] <= 1'b1;
          end
          if (format_pop && head_bank && (head.bank == 1'(bank))) begin
            popped_q[bank] <= 1'b1;
          end
          for (int engine = 0; engine < ENGINES; engine++) begin
            if (job_take[engine] && (job_bank[engine] == 1'(bank))) begin
              lanes_taken_q[bank][job_pixel[engine]] <= 1'b1;
            end
          end
          if (u_proc_if.active && (u_proc_if.bank == 1'(bank))) begin
            lanes_read_q[bank] <= lanes_read_q[bank] + READS_W'(read_done[0])
                + READS_W'(read_done[1]);
          end
        end
      end
    end
  end

  // The older of two held banks, or the one held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= 1'b0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (complete[bank] && held_q[1-bank]) begin
          older_q <= !1'(bank);
        end
      end
      if (open_with_bank && !(held_q[!u_frame_if.free_bank] && !complete[!u_frame_if.free_bank]))
      begin
        older_q <= u_frame_if.free_bank;
      end
    end
  end

  // Jobs taken and lanes read by each engine since the draining frame started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_q  <= '0;
      reads_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (u_proc_if.start) begin
          jobs_q[engine]  <= JOB_COUNT_W'(job_take[engine]);
          reads_q[engine] <= '0;
        end else begin
          jobs_q[engine]  <= jobs_q[engine] + JOB_COUNT_W'(job_take[engine]);
          reads_q[engine] <= reads_q[engine] + JOB_COUNT_W'(read_done[engine]);
        end
      end
    end
  end

  // Tail run
  assign tail_open_run = u_dut.u_token_queue.tail_open_run;
  assign tail_opened = u_dut.u_token_queue.tail_opened;
  assign tail_full = tail_open_run && (tail_opened >= FRAME_W'(RUN_MAX));

  // A strobe held back by a full run, until a bank frame ends that run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_q <= 1'b0;
    end else if (strobe && !u_frame_if.open_allowed && tail_full) begin
      blocked_q <= 1'b1;
    end else if (open_with_bank) begin
      blocked_q <= 1'b0;
    end
  end

  // Queue entries by their place from the head
  always_comb begin
    for (int index = 0; index < TOKEN_DEPTH; index++) begin
      place[index] = PTR_W'(index) - head_ptr;
      live[index]  = count > (TOKEN_DEPTH + 1)'(place[index]);
    end
    for (int index = 0; index < TOKEN_DEPTH; index++) begin
      tail[index] = live[index] && !live[(index+1)%TOKEN_DEPTH];
      next_frame[index] = entry[index].frame
          + ((entry[index].kind == TOKEN_BANK) ? FRAME_W'(1) : entry[index].run_opened);
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_tokens[bank] = '0;
      for (int index = 0; index < TOKEN_DEPTH; index++) begin
        if (live[index] && (entry[index].kind == TOKEN_BANK) && (entry[index].bank == 1'(bank)))
        begin
          bank_tokens[bank] += 3'd1;
        end
      end
    end
  end

  // Lanes a draining bank has handed out, from the jobs each engine has taken
  function automatic logic [LANES-1:0] lanes_of(input logic [ENGINES-1:0][JOB_COUNT_W-1:0] jobs);
    logic [LANES-1:0] lanes;
    lanes = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int job = 0; job < JOBS_PER_ENGINE; job++) begin
        if (JOB_COUNT_W'(job) < jobs[engine]) begin
          lanes[job*ENGINES+engine] = 1'b1;
        end
      end
    end
    return lanes;
  endfunction

  // (a) Frames are reported in the order they opened, each after it has closed
  always_comb begin
    if (started && report) begin
      assert (report_frame == reported_q);
      assert (reported_q != opened_q);
      assert (!(frame_open_q && (reported_q == opened_q - 1'b1)));
    end
    if (started && bank_start) begin
      assert (u_proc_if.frame == head.frame);
    end
  end

  // (b) The tokens from the head to the tail hold every opened frame not yet reported, once each
  // and in order, and the queue holds at most TOKEN_BOUND tokens
  always_comb begin
    if (started) begin
      assert (count <= (TOKEN_DEPTH + 1)'(TOKEN_BOUND));
      if (count == '0) begin
        assert (reported_q == opened_q);
      end else if (head.kind == TOKEN_RUN) begin
        assert (head.frame + head.run_emitted == reported_q);
      end else begin
        assert (head.frame + FRAME_W'(writing_bank_q) == reported_q);
      end
      for (int index = 0; index < TOKEN_DEPTH; index++) begin
        if (tail[index]) begin
          assert (next_frame[index] == opened_q);
        end else if (live[index]) begin
          assert (entry[(index+1)%TOKEN_DEPTH].frame == next_frame[index]);
        end
      end
    end
  end

  // (e) No run holds more than RUN_MAX frames, and no frame opens while the tail run is full and no
  // bank is free
  always_comb begin
    if (started) begin
      if (open && !u_frame_if.free_valid && tail_open_run) begin
        assert (tail_opened < FRAME_W'(RUN_MAX));
      end
      for (int index = 0; index < TOKEN_DEPTH; index++) begin
        if (live[index] && (entry[index].kind == TOKEN_RUN)) begin
          assert (entry[index].run_opened <= FRAME_W'(RUN_MAX));
        end
      end
    end
  end

  // (c) A bank opens again only after every lane was read and cleared and its token was popped
  always_comb begin
    if (started) begin
      if (open_with_bank) begin
        assert (!held_q[u_frame_if.free_bank]);
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_state[bank] == 2'd0) begin
          assert (!held_q[bank]);
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (job_take[engine]) begin
          assert (u_proc_if.active && (job_bank[engine] == u_proc_if.bank));
          assert (draining[job_bank[engine]]);
          assert (!lanes_taken_q[job_bank[engine]][job_pixel[engine]]);
        end
        if (read_done[engine]) begin
          assert (u_proc_if.active && draining[u_proc_if.bank]);
        end
      end
      if (format_pop && head_bank) begin
        assert (draining[head.bank]);
      end
    end
  end

  // (d) A FULL bank that holds the oldest frame is DRAINING STEP_CYCLES after its events have left
  // the pipelines, and FREE STEP_CYCLES after its last lane read and its token's pop
  always_comb begin
    if (started) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (start_due_q[bank]) begin
          assert (u_proc_if.start && (u_proc_if.bank == 1'(bank)));
        end
        if (complete_q[bank]) begin
          assert (bank_state[bank] == 2'd0);
        end
      end
      if (u_proc_if.start) begin
        assert (start_due_q[u_proc_if.bank]);
      end

      // The head never blocks the tokens behind it: a run there can be taken or retired, and a
      // bank frame there holds the bank that drains next
      if (head_run && (count > (TOKEN_DEPTH + 1)'(1))) begin
        assert (run_pending || run_done);
      end
      if (head_bank && held_q[!head.bank] && !popped_q[!head.bank]) begin
        assert (older_q == head.bank);
      end
    end
  end

  // Invariants that make the proof inductive. A bounded run can leave them out, so that a planted
  // fault shows up in the properties above.
  if (INVARIANTS) begin : g_invariants
    always_comb begin
      if (started) begin
        assert (u_dut.frame_number_q == opened_q);
        assert (u_dut.open_has_bank_q == open_has_bank_q);
        assert (u_dut.open_bank_q == open_bank_q);
        assert (PTR_W'(write_ptr - head_ptr) == PTR_W'(count));
        if (allowed_q) begin
          assert (u_frame_if.free_valid || !tail_full);
        end
        if (blocked_q) begin
          assert (tail_full);
        end
        if (|held_q) begin
          assert (u_dut.oldest_bank_q == older_q);
          assert (held_q[older_q]);
        end
        if (&held_q) begin
          assert (closed_q[older_q]);
          assert (!draining[!older_q]);
        end
        assert (!(&draining));

        // Bank states
        for (int bank = 0; bank < BANKS; bank++) begin
          case (bank_state[bank])
            2'd0: assert (!held_q[bank]);
            2'd1: assert (held_q[bank] && !closed_q[bank] && !draining[bank]);
            2'd2: assert (held_q[bank] && closed_q[bank] && !draining[bank]);
            default: assert (draining[bank] && closed_q[bank]);
          endcase
          if (held_q[bank]) begin
            assert (u_dut.context_frame_q[bank] == bank_frame_q[bank]);
            assert (!complete_q[bank]);
            assert (bank_tokens[bank] == 3'(!popped_q[bank]));
            if (popped_q[bank]) begin
              assert (drain_seen_q[bank]);
            end
            if (!draining[bank]) begin
              assert (lanes_taken_q[bank] == '0 && lanes_read_q[bank] == '0);
            end
          end else begin
            assert (bank_tokens[bank] == '0);
          end
          if (held_q[bank] && !closed_q[bank]) begin
            assert (frame_open_q && open_has_bank_q && (open_bank_q == 1'(bank)));
          end
        end
        if (frame_open_q && open_has_bank_q) begin
          assert (held_q[open_bank_q] && !closed_q[open_bank_q]);
        end

        // Draining frame and its jobs
        assert (u_proc_if.active == (|draining));
        if (u_proc_if.start) begin
          assert (u_proc_if.active);
          assert (bank_state[u_proc_if.bank] == 2'd3);
          assert (!drain_seen_q[u_proc_if.bank] && !popped_q[u_proc_if.bank]);
          assert (job_valid == '1);
          assert (u_dut.job_index_q[0] == '0 && u_dut.job_index_q[1] == '0);
          assert (u_dut.reads_done_q == '0 && !u_dut.proc_popped_q);
          assert (lanes_taken_q[u_proc_if.bank] == '0 && lanes_read_q[u_proc_if.bank] == '0);
          assert (reads_q == jobs_q);
        end else if (u_proc_if.active) begin
          assert (draining[u_proc_if.bank]);
          assert (bank_state[u_proc_if.bank] == 2'd3);
          assert (u_dut.proc_popped_q == popped_q[u_proc_if.bank]);
          assert (u_dut.reads_done_q == lanes_read_q[u_proc_if.bank]);
          assert (lanes_read_q[u_proc_if.bank] == READS_W'(reads_q[0]) + READS_W'(reads_q[1]));
          assert (lanes_taken_q[u_proc_if.bank] == lanes_of(jobs_q));
          for (int engine = 0; engine < ENGINES; engine++) begin
            assert (jobs_q[engine] <= JOB_COUNT_W'(JOBS_PER_ENGINE));
            assert (reads_q[engine] <= jobs_q[engine]);
            assert (job_valid[engine] == (jobs_q[engine] != JOB_COUNT_W'(JOBS_PER_ENGINE)));
            assert (u_dut.job_index_q[engine] == JOB_W'(jobs_q[engine]));
          end
        end else begin
          assert (job_valid == '0);
          assert (reads_q == jobs_q);
          assert (!u_proc_if.start);
        end
        if (u_dut.proc_start_q) begin
          assert (u_dut.proc_active_q);
        end

        // Queue entries
        if (frame_open_q && !open_has_bank_q) begin
          assert (count != '0);
        end
        for (int index = 0; index < TOKEN_DEPTH; index++) begin
          if (live[index]) begin
            if (entry[index].kind == TOKEN_BANK) begin
              assert (held_q[entry[index].bank] && !popped_q[entry[index].bank]);
              assert (bank_frame_q[entry[index].bank] == entry[index].frame);
              for (int later = 0; later < TOKEN_DEPTH; later++) begin
                if (live[later] && (place[later] > place[index])
                    && (entry[later].kind == TOKEN_BANK)) begin
                  assert (entry[index].bank == older_q);
                end
              end
            end else begin
              assert (entry[index].run_opened != '0);
              assert (entry[index].run_emitted <= entry[index].run_closed);
              assert (entry[index].run_closed <= entry[index].run_opened);
              if (place[index] != '0) begin
                assert (entry[index].run_emitted == '0);
              end
              if (entry[index].run_ended) begin
                assert (entry[index].run_closed == entry[index].run_opened);
              end
            end
            if (!tail[index]) begin
              assert (entry[index].kind == TOKEN_BANK
                  || entry[(index+1)%TOKEN_DEPTH].kind == TOKEN_BANK);
              if (entry[index].kind == TOKEN_RUN) begin
                assert (entry[index].run_ended);
              end
            end else if (entry[index].kind == TOKEN_RUN) begin
              assert (!entry[index].run_ended);
              if (frame_open_q && !open_has_bank_q) begin
                assert (entry[index].run_opened == entry[index].run_closed + 1'b1);
              end else begin
                assert (entry[index].run_opened == entry[index].run_closed);
              end
            end else begin
              assert (!(frame_open_q && !open_has_bank_q));
            end
          end
        end

        // Formatter
        if (!writing_q) begin
          assert (record_q == '0 && !writing_bank_q);
        end
        if (writing_bank_q) begin
          assert (head_bank && draining[head.bank] && !popped_q[head.bank]);
          assert (u_proc_if.active && (u_proc_if.bank == head.bank));
        end else if (writing_q) begin
          assert (head_run && (head.run_emitted != '0));
        end
      end
    end
  end

  // Reachability: the queue at its greatest depth, a run of two dropped frames written and
  // retired, a bank taken again, a token popped before the last lane read, both banks FULL with
  // bank 1 the older, and a strobe held back by a full run before a bank frame ends that run
  always_comb begin
    if (started) begin
      cover (count == (TOKEN_DEPTH + 1)'(TOKEN_BOUND));
      cover (format_pop && run_done && (head.run_opened == FRAME_W'(2)));
      cover (open_with_bank && used_q[u_frame_if.free_bank]);
      cover (format_pop && head_bank && (u_dut.reads_done_q != READS_W'(LANES)));
      cover ((bank_state[0] == 2'd2) && (bank_state[1] == 2'd2) && older_q);
      cover (blocked_q && open_with_bank && tail_full);
    end
  end
endmodule
