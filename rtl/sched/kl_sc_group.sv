// Strobes, frame groups, group completion and the frame log of the slot planner.
// Walk slots and completion strobes meet here, and the shot ID, the edges since the last strobe
// and the group's counts step with both. A group that is left partly filled by a FIRE-clear segment
// or by the state leaving Locked is completed with fire-low strobes, each at the first edge that is
// SLOT_MIN after the strobe before it, and the walk holds its slots back while that runs. A group's
// log entry is pushed at its last strobe.
module kl_sc_group
  import kl_sc_pkg::*;
#(
    parameter int GAP_W = SLOT_MIN_W + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         walk_slot,
    input  logic                         fired,
    input  logic       [    PHASE_W-1:0] slot_phase,
    input  logic                         fire_clear,
    input  logic                         leave,
    input  logic                         disabled,
    input  logic                         rise,
    input  logic       [    GROUP_W-1:0] period_count,
    input  logic       [    SHOTS_W-1:0] frame_shots,
    input  logic       [ SLOT_MIN_W-1:0] slot_min,
    input  logic                         log_pop,
    output logic                         strobe,
    output logic                         fill,
    output logic                         denied,
    output logic       [      GAP_W-1:0] gap,
    output logic                         completing,
    output logic                         log_push,
    output logic                         log_overflow,
    output logic       [       ID_W-1:0] next_id,
    output log_entry_t                   log_head,
    output logic       [LOG_LEVEL_W-1:0] log_level,
    output logic                         shot_strobe_o,
    output logic       [       ID_W-1:0] shot_id_o,
    output logic                         fire_o
);

  localparam int PointerW = $clog2(LOG_DEPTH);
  localparam logic [GAP_W-1:0] GapMax = '1;
  localparam logic [LOG_LEVEL_W-1:0] LogFull = LOG_LEVEL_W'(LOG_DEPTH);

  logic [GAP_W-1:0] gap_q;
  logic [ID_W-1:0] next_id_q;
  logic strobe_q;
  logic [ID_W-1:0] shot_id_q;
  logic fire_q;

  logic [SHOTS_W-1:0] count_q;
  logic [SHOTS_W-1:0] size_q;
  logic [LOG_COUNT_W-1:0] fired_q;
  logic [LOG_COUNT_W-1:0] denied_q;
  logic [LOG_COUNT_W-1:0] filled_q;
  logic [GROUP_W-1:0] group_q;
  logic [GROUP_W-1:0] period_q;
  logic [PHASE_W-1:0] first_phase_q;
  logic completing_q;
  group_end_e end_q;

  log_entry_t entries_q[LOG_DEPTH];
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [LOG_LEVEL_W-1:0] level_q;

  logic fill_now;
  logic denied_now;
  logic first;
  logic [SHOTS_W-1:0] size;
  logic [SHOTS_W-1:0] count_next;
  logic group_done;
  logic open_after;
  logic completion_start;
  log_entry_t entry;
  logic push_taken;
  logic pop_taken;

  // Strobes at the coming edge
  assign fill_now   = completing_q && (gap_q >= GAP_W'(slot_min));
  assign strobe     = walk_slot || fill_now;
  assign denied_now = walk_slot && !fired;

  // Edges from the last strobe to the coming edge, saturating, and the shot ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q     <= GapMax;
      next_id_q <= '0;
    end else if (strobe) begin
      gap_q     <= GAP_W'(1);
      next_id_q <= next_id_q + 1'b1;
    end else if (gap_q != GapMax) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q  <= 1'b0;
      shot_id_q <= '0;
      fire_q    <= 1'b0;
    end else begin
      strobe_q  <= strobe;
      shot_id_q <= strobe ? next_id_q : '0;
      fire_q    <= fired;
    end
  end

  // Group size and end
  assign first = (count_q == '0);
  assign size = !first ? size_q : (frame_shots == '0) ? SHOTS_W'(1) : frame_shots;
  assign count_next = count_q + 1'b1;
  assign group_done = strobe && (count_next == size);
  assign open_after = strobe ? !group_done : !first;
  assign completion_start = (fire_clear || leave) && open_after && !completing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= '0;
      size_q        <= '0;
      fired_q       <= '0;
      denied_q      <= '0;
      filled_q      <= '0;
      group_q       <= '0;
      period_q      <= '0;
      first_phase_q <= '0;
    end else if (group_done) begin
      count_q  <= '0;
      fired_q  <= '0;
      denied_q <= '0;
      filled_q <= '0;
      group_q  <= group_q + 1'b1;
    end else if (strobe) begin
      count_q  <= count_next;
      size_q   <= size;
      fired_q  <= fired_q + LOG_COUNT_W'(fired);
      denied_q <= denied_q + LOG_COUNT_W'(denied_now);
      filled_q <= filled_q + LOG_COUNT_W'(fill_now);
      if (first) begin
        period_q      <= period_count + GROUP_W'(rise);
        first_phase_q <= slot_phase;
      end
    end
  end

  // Completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      completing_q <= 1'b0;
      end_q        <= END_FULL;
    end else if (completing_q) begin
      completing_q <= !group_done;
    end else if (completion_start) begin
      completing_q <= 1'b1;
      end_q        <= !leave ? END_NO_FIRE : disabled ? END_DISABLE : END_FAULT;
    end
  end

  // Entry of the group ending at the coming edge
  always_comb begin
    entry.group        = group_q;
    entry.period_count = first ? period_count + GROUP_W'(rise) : period_q;
    entry.first_phase  = first ? slot_phase : first_phase_q;
    entry.fired        = fired_q + LOG_COUNT_W'(fired);
    entry.denied       = denied_q + LOG_COUNT_W'(denied_now);
    entry.filled       = filled_q + LOG_COUNT_W'(fill_now);
    entry.group_end    = completing_q ? end_q : END_FULL;
  end

  // Frame log
  assign pop_taken  = log_pop && (level_q != '0);
  assign push_taken = group_done && ((level_q != LogFull) || pop_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      level_q         <= '0;
    end else begin
      if (push_taken) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop_taken) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      level_q <= level_q + LOG_LEVEL_W'(push_taken) - LOG_LEVEL_W'(pop_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LOG_DEPTH; i++) begin
        entries_q[i] <= '0;
      end
    end else if (push_taken) begin
      entries_q[write_pointer_q] <= entry;
    end
  end

  assign shot_strobe_o = strobe_q;
  assign shot_id_o     = shot_id_q;
  assign fire_o        = fire_q;
  assign fill          = fill_now;
  assign denied        = denied_now;
  assign gap           = gap_q;
  assign completing    = completing_q;
  assign log_push      = group_done;
  assign log_overflow  = group_done && !push_taken;
  assign next_id       = next_id_q;
  assign log_head      = (level_q != '0) ? entries_q[read_pointer_q] : '0;
  assign log_level     = level_q;

endmodule
