// Frame sequencer: frame numbers, bank states, frame tokens and pixel jobs
// Each opened frame gets the next frame number and either a free bank or a place in a dropped run.
// A bank keeps the context of its frame (parameters from open, span, flags and drops from close)
// until the formatter has written the frame. The oldest full bank drains once the accumulator and
// ingest hold none of its events: we hand eight pixel jobs to each engine and free the bank after
// all 16 lanes are read and cleared and the formatter has popped its token.
module kl_frame_seq
  import kl_pkg::*;
#(
    parameter int RUN_MAX = RUN_MAX_DEFAULT
) (
    input logic           clk,
    input logic           rst_n,
          kl_ctrl_if.use_ ctrl,
          kl_frame_if.seq frame,
          kl_evt_if.mon   evt,
          kl_proc_if.seq  proc,
          kl_job_if.seq   job0,
          kl_job_if.seq   job1,
          kl_token_if.seq token,
          kl_stat_if.seq  stat
);

  typedef enum logic [1:0] {
    BANK_FREE         = 2'd0,
    BANK_ACCUMULATING = 2'd1,
    BANK_FULL         = 2'd2,
    BANK_DRAINING     = 2'd3
  } bank_state_e;

  // Run totals live in a ring with one slot per run in the queue. Tokens alternate between runs
  // and at most two bank frames, so no more than three runs are ever queued. The ring is stored in
  // four entries so that every pointer value reads a real one, and the fourth is never written.
  localparam int RUN_SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int RUN_ENTRIES = 2 ** SLOT_W;
  localparam int JOBS_PER_ENGINE = LANES / ENGINES;
  localparam int JOB_W = $clog2(JOBS_PER_ENGINE);
  localparam int READS_W = $clog2(LANES + 1);

  typedef logic [LANES-1:0][STAT_W-1:0] lane_drops_t;

  bank_state_e                    bank_state_q           [      BANKS];
  logic                           oldest_bank_q;

  // Bank contexts
  logic           [  FRAME_W-1:0] context_frame_q        [      BANKS];
  kl_param_t                      context_param_q        [      BANKS];
  logic                           context_first_q        [      BANKS];
  logic           [   SPAN_W-1:0] context_span_q         [      BANKS];
  kl_shot_flags_t                 context_flags_q        [      BANKS];
  lane_drops_t                    context_drops_q        [      BANKS];
  logic           [    LANES-1:0] context_hot_q          [      BANKS];

  // Open frame
  logic           [  FRAME_W-1:0] frame_number_q;
  logic                           open_has_bank_q;
  logic                           open_bank_q;
  logic                           open_with_bank;
  logic                           open_dropped;
  logic                           close_with_bank;
  logic                           close_dropped;

  // Run totals
  lane_drops_t                    run_drops_q            [RUN_ENTRIES];
  logic           [    LANES-1:0] run_hot_q              [RUN_ENTRIES];
  logic           [   SLOT_W-1:0] run_head_slot_q;
  logic           [   SLOT_W-1:0] run_tail_slot_q;
  logic           [   SLOT_W-1:0] run_new_slot;
  logic           [   SLOT_W-1:0] run_next_head_slot;
  logic                           run_started;
  logic                           tail_full_next;
  logic                           run_consumed;
  logic                           run_retired;
  lane_drops_t                    run_drops_sum;

  // Draining
  logic           [    BANKS-1:0] drain_ready;
  logic                           drain_start;
  logic                           drain_bank;
  logic                           drain_release;
  logic                           proc_active_q;
  logic                           proc_start_q;
  logic                           proc_bank_q;
  kl_param_t                      proc_param_q;
  logic                           proc_prev_valid_q;
  logic                           proc_popped_q;
  logic           [  READS_W-1:0] reads_done_q;
  logic           [  FRAME_W-1:0] last_processed_q;
  logic                           last_processed_valid_q;
  logic           [  ENGINES-1:0] job_valid_q;
  logic           [    JOB_W-1:0] job_index_q            [    ENGINES];
  logic           [  ENGINES-1:0] job_ready;
  logic           [  ENGINES-1:0] job_read_done;

  kl_token_t                      head;
  logic                           head_valid;
  logic           [TOKEN_DEPTH:0] token_count;

  // Opens and closes
  assign frame.free_valid = (bank_state_q[0] == BANK_FREE) || (bank_state_q[1] == BANK_FREE);
  assign frame.free_bank = bank_state_q[0] != BANK_FREE;

  // The tracker decides an open one cycle before it reaches us, so open_allowed looks at the next
  // cycle: a bank FREE now or released now, or room in the tail run after the open arriving now.
  assign frame.open_allowed = frame.free_valid || drain_release || !tail_full_next;

  assign open_with_bank = frame.open && frame.free_valid;
  assign open_dropped = frame.open && !frame.free_valid;
  assign close_with_bank = frame.close && open_has_bank_q;
  assign close_dropped = frame.close && !open_has_bank_q;

  assign stat.frame_opened = frame.open;
  assign stat.frame_dropped = open_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_number_q  <= '0;
      open_has_bank_q <= 1'b0;
      open_bank_q     <= 1'b0;
    end else begin
      if (frame.open) begin
        frame_number_q  <= frame_number_q + 1'b1;
        open_has_bank_q <= frame.free_valid;
        open_bank_q     <= frame.free_bank;
      end
    end
  end

  // Bank contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        context_frame_q[bank] <= '0;
        context_param_q[bank] <= PARAM_RESET;
        context_first_q[bank] <= 1'b0;
        context_span_q[bank]  <= '0;
        context_flags_q[bank] <= '0;
        context_drops_q[bank] <= '0;
        context_hot_q[bank]   <= '0;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (open_with_bank && (frame.free_bank == 1'(bank))) begin
          context_frame_q[bank] <= frame_number_q;
          context_param_q[bank] <= frame.open_param;
          context_first_q[bank] <= frame.open_first;
        end
        if (close_with_bank && (open_bank_q == 1'(bank))) begin
          context_span_q[bank]  <= frame.close_span;
          context_flags_q[bank] <= frame.close_flags;
          context_drops_q[bank] <= frame.close_drops;
          context_hot_q[bank]   <= frame.close_hot;
        end
      end
    end
  end

  // Bank states
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain_ready
    assign drain_ready[bank] = (bank_state_q[bank] == BANK_FULL)
        && (bank_state_q[1-bank] != BANK_DRAINING)
        && !((bank_state_q[1-bank] == BANK_FULL) && (oldest_bank_q != 1'(bank)))
        && !evt.pipe_busy[bank] && !frame.ingest_busy[bank];
  end

  assign drain_start = |drain_ready;
  assign drain_bank = !drain_ready[0];
  assign drain_release = proc_active_q && proc_popped_q && (reads_done_q == READS_W'(LANES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_state_q[bank] <= BANK_FREE;
      end
      oldest_bank_q <= 1'b0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (open_with_bank && (frame.free_bank == 1'(bank))) begin
          bank_state_q[bank] <= BANK_ACCUMULATING;
        end else if (close_with_bank && (open_bank_q == 1'(bank))) begin
          bank_state_q[bank] <= BANK_FULL;
        end else if (drain_start && (drain_bank == 1'(bank))) begin
          bank_state_q[bank] <= BANK_DRAINING;
        end else if (drain_release && (proc_bank_q == 1'(bank))) begin
          bank_state_q[bank] <= BANK_FREE;
        end
      end

      // The other bank is the older one whenever it is held
      if (drain_release) begin
        oldest_bank_q <= !proc_bank_q;
      end
      if (open_with_bank && (bank_state_q[!frame.free_bank] == BANK_FREE)) begin
        oldest_bank_q <= frame.free_bank;
      end
    end
  end

  // Draining frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      proc_active_q          <= 1'b0;
      proc_start_q           <= 1'b0;
      proc_bank_q            <= 1'b0;
      proc_param_q           <= PARAM_RESET;
      proc_prev_valid_q      <= 1'b0;
      proc_popped_q          <= 1'b0;
      reads_done_q           <= '0;
      last_processed_q       <= '0;
      last_processed_valid_q <= 1'b0;
    end else begin
      proc_start_q <= drain_start;
      if (drain_start) begin
        proc_active_q <= 1'b1;
        proc_bank_q <= drain_bank;
        proc_param_q <= context_param_q[drain_bank];
        proc_prev_valid_q <= last_processed_valid_q && !context_first_q[drain_bank]
            && (context_frame_q[drain_bank] == last_processed_q + 1'b1);
        proc_popped_q <= 1'b0;
        reads_done_q <= '0;
        last_processed_q <= context_frame_q[drain_bank];
        last_processed_valid_q <= 1'b1;
      end else begin
        if (drain_release) begin
          proc_active_q <= 1'b0;
        end
        if (token.pop && (head.kind == TOKEN_BANK)) begin
          proc_popped_q <= 1'b1;
        end
        reads_done_q <= reads_done_q + READS_W'(job_read_done[0]) + READS_W'(job_read_done[1]);
      end
    end
  end

  assign proc.active = proc_active_q;
  assign proc.start = proc_start_q;
  assign proc.bank = proc_bank_q;
  assign proc.frame = context_frame_q[proc_bank_q];
  assign proc.span = context_span_q[proc_bank_q];
  assign proc.prev_valid = proc_prev_valid_q;
  // Parameters are a registered copy, to keep the bank select off the units' multiplier paths
  assign proc.param = proc_param_q;

  // Pixel jobs, engine e takes pixels e, e+2, ... e+14
  assign job_ready = {job1.ready, job0.ready};
  assign job_read_done = {job1.read_done, job0.read_done};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= '0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        job_index_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (drain_start) begin
          job_valid_q[engine] <= 1'b1;
          job_index_q[engine] <= '0;
        end else if (job_valid_q[engine] && job_ready[engine]) begin
          job_index_q[engine] <= job_index_q[engine] + 1'b1;
          if (job_index_q[engine] == JOB_W'(JOBS_PER_ENGINE - 1)) begin
            job_valid_q[engine] <= 1'b0;
          end
        end
      end
    end
  end

  assign job0.valid = job_valid_q[0];
  assign job0.pixel = {job_index_q[0], 1'b0};
  assign job0.bank  = proc_bank_q;
  assign job0.last  = job_index_q[0] == JOB_W'(JOBS_PER_ENGINE - 1);

  assign job1.valid = job_valid_q[1];
  assign job1.pixel = {job_index_q[1], 1'b1};
  assign job1.bank  = proc_bank_q;
  assign job1.last  = job_index_q[1] == JOB_W'(JOBS_PER_ENGINE - 1);

  // Token queue
  kl_token_queue #(
      .RUN_MAX(RUN_MAX)
  ) u_token_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .open_bank     (open_with_bank),
      .open_dropped  (open_dropped),
      .open_bank_id  (frame.free_bank),
      .open_frame    (frame_number_q),
      .close_dropped (close_dropped),
      .take          (token.run_take),
      .pop           (token.pop),
      .run_started   (run_started),
      .tail_full_next(tail_full_next),
      .head_valid    (head_valid),
      .head          (head),
      .count         (token_count)
  );

  assign token.head_valid = head_valid;
  assign token.head = head;
  assign token.head_drops = context_drops_q[head.bank];
  assign token.head_hot = context_hot_q[head.bank];
  assign token.head_flags = context_flags_q[head.bank];
  assign token.count = token_count;

  // Run totals. A take that writes the last closed frame of the run consumes the totals, and a
  // close in the same cycle is added after the clear. A take for an earlier frame writes zero
  // drops and leaves the totals for the frame that follows.
  assign run_new_slot = (run_tail_slot_q == SLOT_W'(RUN_SLOTS - 1)) ? '0 : run_tail_slot_q + 1'b1;
  assign run_next_head_slot = (run_head_slot_q == SLOT_W'(RUN_SLOTS - 1)) ? '0
      : run_head_slot_q + 1'b1;
  assign run_consumed = token.run_take && (head.run_emitted + 1'b1 == head.run_closed);
  assign run_retired = token.pop && (head.kind == TOKEN_RUN);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_run_sum
    logic [STAT_W:0] sum;

    // Add before the clear is known, and let the clear pick the close's drops alone
    assign sum = run_drops_q[run_tail_slot_q][lane] + frame.close_drops[lane];
    assign run_drops_sum[lane] = (run_consumed && (run_head_slot_q == run_tail_slot_q))
        ? frame.close_drops[lane] : sum[STAT_W] ? STAT_MAX : sum[STAT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < RUN_ENTRIES; slot++) begin
        run_drops_q[slot] <= '0;
        run_hot_q[slot]   <= '0;
      end
      run_head_slot_q <= '0;
      run_tail_slot_q <= SLOT_W'(RUN_SLOTS - 1);
    end else begin
      if (run_consumed) begin
        run_drops_q[run_head_slot_q] <= '0;
        run_hot_q[run_head_slot_q]   <= '0;
      end
      if (close_dropped) begin
        run_drops_q[run_tail_slot_q] <= run_drops_sum;
        run_hot_q[run_tail_slot_q] <= frame.close_hot
            | ((run_consumed && (run_head_slot_q == run_tail_slot_q)) ? '0
            : run_hot_q[run_tail_slot_q]);
      end
      if (run_started) begin
        run_drops_q[run_new_slot] <= '0;
        run_hot_q[run_new_slot]   <= '0;
        run_tail_slot_q           <= run_new_slot;
      end
      if (run_retired) begin
        run_head_slot_q <= run_next_head_slot;
      end
    end
  end

  assign token.run_drops = run_drops_q[run_head_slot_q];
  assign token.run_hot   = run_hot_q[run_head_slot_q];
endmodule
