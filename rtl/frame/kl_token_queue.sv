// Frame token queue, oldest token at the head
// Every opened frame adds to the tail: a bank frame pushes a token of its own, and a dropped frame
// either joins the open run at the tail or starts a new run. A bank frame that opens behind a run
// ends that run. Closes of dropped frames always land on the tail run, because the closing frame is
// the newest one and a bank token can only be pushed at the same strobe or later. The formatter
// counts written frames of the head run with take and retires the head with pop. The tracker keeps
// a run at RUN_MAX frames or fewer, and tail_full_next tells it that the tail run will be full in
// the next cycle, counting the open presented now.
module kl_token_queue
  import kl_pkg::*;
#(
    parameter int RUN_MAX = RUN_MAX_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      open_bank,
    input  logic                      open_dropped,
    input  logic                      open_bank_id,
    input  logic      [  FRAME_W-1:0] open_frame,
    input  logic                      close_dropped,
    input  logic                      take,
    input  logic                      pop,
    output logic                      run_started,
    output logic                      tail_full_next,
    output logic                      head_valid,
    output kl_token_t                 head,
    output logic      [TOKEN_DEPTH:0] count
);

  localparam int PTR_W = $clog2(TOKEN_DEPTH);

  kl_token_t                      entry_q           [TOKEN_DEPTH];
  logic           [    PTR_W-1:0] head_ptr_q;
  logic           [    PTR_W-1:0] write_ptr_q;
  logic           [TOKEN_DEPTH:0] count_q;

  logic           [    PTR_W-1:0] tail_ptr;
  kl_token_kind_e                 tail_kind;
  logic                           tail_ended;
  logic           [  FRAME_W-1:0] tail_opened;
  logic           [  FRAME_W-1:0] tail_closed;
  logic                           tail_open_run;
  logic                           join_run;
  logic                           end_run;
  logic                           push;
  kl_token_t                      pushed;
  logic           [  FRAME_W-1:0] tail_opened_next;
  logic           [  FRAME_W-1:0] tail_closed_next;
  logic           [  FRAME_W-1:0] head_emitted_next;
  logic                           tail_full;
  logic                           tail_near_full;

  // Tail and head
  assign tail_ptr = write_ptr_q - 1'b1;
  assign tail_kind = entry_q[tail_ptr].kind;
  assign tail_ended = entry_q[tail_ptr].run_ended;
  assign tail_opened = entry_q[tail_ptr].run_opened;
  assign tail_closed = entry_q[tail_ptr].run_closed;
  assign head = entry_q[head_ptr_q];
  assign head_valid = count_q != '0;
  assign count = count_q;

  // Run merging
  assign tail_open_run = (count_q != '0) && (tail_kind == TOKEN_RUN) && !tail_ended;
  assign join_run = open_dropped && tail_open_run;
  assign run_started = open_dropped && !tail_open_run;
  assign end_run = open_bank && tail_open_run;
  assign push = open_bank || run_started;

  // Run limit, one cycle ahead. A bank open ends the tail run, and a new run starts with one frame.
  assign tail_full = tail_open_run && (tail_opened >= FRAME_W'(RUN_MAX));
  assign tail_near_full = tail_open_run && (tail_opened >= FRAME_W'(RUN_MAX - 1));

  always_comb begin
    if (open_bank) begin
      tail_full_next = 1'b0;
    end else if (join_run) begin
      tail_full_next = tail_near_full;
    end else if (run_started) begin
      tail_full_next = RUN_MAX == 1;
    end else begin
      tail_full_next = tail_full;
    end
  end

  assign tail_opened_next  = tail_opened + 1'b1;
  assign tail_closed_next  = tail_closed + 1'b1;
  assign head_emitted_next = head.run_emitted + 1'b1;

  always_comb begin
    pushed = '0;
    pushed.frame = open_frame;
    if (open_bank) begin
      pushed.kind = TOKEN_BANK;
      pushed.bank = open_bank_id;
    end else begin
      pushed.kind = TOKEN_RUN;
      pushed.run_opened = FRAME_W'(1);
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < TOKEN_DEPTH; index++) begin
        entry_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < TOKEN_DEPTH; index++) begin
        if (push && (write_ptr_q == PTR_W'(index))) begin
          entry_q[index] <= pushed;
        end else begin
          if (tail_ptr == PTR_W'(index)) begin
            if (join_run) begin
              entry_q[index].run_opened <= tail_opened_next;
            end
            if (close_dropped) begin
              entry_q[index].run_closed <= tail_closed_next;
            end
            if (end_run) begin
              entry_q[index].run_ended <= 1'b1;
            end
          end
          if (take && (head_ptr_q == PTR_W'(index))) begin
            entry_q[index].run_emitted <= head_emitted_next;
          end
        end
      end
    end
  end

  // The run counts must hold the limit without wrapping
  if (RUN_MAX < 1 || RUN_MAX > 2 ** FRAME_W - 1) begin : g_run_max_range
    $error("RUN_MAX %0d outside 1 to %0d", RUN_MAX, 2 ** FRAME_W - 1);
  end

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end
endmodule
