// Segment table walk of the slot planner, one pass over the active bank per mirror period.
// A walk starts at every rising edge accepted into Locked. Each step is prepared by a fixed schedule
// that a countdown runs from the edge at which the step before it resolved: fetch the entries, form
// the segment bound, put the slot phase and the bound through the multiplier, then compare. All of
// it is done within the 16 edges after which the step is ready, and the step then resolves as a
// FIRE-clear segment, a late or spacing skip, or a wait for the slot edge. There the slot is
// checked again, and it strobes unless a group completion runs or a strobe came within SLOT_MIN.
// The compares also tell whether the slot's landing window reaches back into the segment before
// or on into the one after, which gives the regions the governor must judge.
module kl_sc_walk
  import kl_sc_pkg::*;
#(
    parameter int GAP_W = SLOT_MIN_W + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  lock_state_e                  state_q,
    input  lock_state_e                  state_d,
    input  logic                         rise,
    input  logic        [  PERIOD_W-1:0] period_d,
    input  logic signed [  OFFSET_W-1:0] offset,
    input  logic        [SLOT_MIN_W-1:0] slot_min,
    input  logic        [  WINDOW_W-1:0] landing_window,
    input  logic        [  WINDOW_W-1:0] landing_lead,
    input  logic                         completing,
    input  logic                         strobe,
    input  logic        [     GAP_W-1:0] gap,
    output logic                         table_read,
    output logic        [SEG_ADDR_W-1:0] table_addr,
    input  segment_t                     table_data,
    input  logic        [SEG_ADDR_W-1:0] last_index,
    output logic                         slot,
    output logic        [   PHASE_W-1:0] slot_phase,
    output logic        [  REGION_W-1:0] region,
    output logic        [  REGION_W-1:0] region_other,
    output logic                         two_regions,
    output logic                         three_regions,
    output logic                         fire_clear,
    output logic                         late,
    output logic                         spacing,
    output logic                         missed
);

  localparam int CountW = $clog2(STEP_EDGES);
  localparam int MultLatency = 6;
  localparam logic [SEG_ADDR_W-1:0] LastEntry = SEG_ADDR_W'(SEGMENTS - 1);
  localparam logic [PHASE_W:0] PhaseEnd = (PHASE_W + 1)'(1) << PHASE_W;
  localparam logic [GAP_W-1:0] LeadMax = '1;

  // Schedule, as the countdown value of each action
  localparam logic [CountW-1:0] AtFetch = CountW'(STEP_EDGES - 1);
  localparam logic [CountW-1:0] AtFirst = AtFetch - 1;
  localparam logic [CountW-1:0] AtSecond = AtFetch - 2;
  localparam logic [CountW-1:0] AtBound = AtFetch - 3;
  localparam logic [CountW-1:0] AtMore = AtFetch - 4;
  localparam logic [CountW-1:0] AtSlotEdge = AtBound - CountW'(MultLatency);
  localparam logic [CountW-1:0] AtBoundEdge = AtSlotEdge - 1;
  localparam logic [CountW-1:0] AtReach = AtSlotEdge - 2;
  localparam logic [CountW-1:0] AtRegions = AtSlotEdge - 3;

  // How the step after a resolved one is found
  typedef enum logic [1:0] {
    ADVANCE_START   = 2'd0,
    ADVANCE_SLOT    = 2'd1,
    ADVANCE_SEGMENT = 2'd2
  } advance_e;

  logic [TIME_W-1:0] now_q;

  logic walk_q;
  logic wait_q;
  logic [CountW-1:0] count_q;
  advance_e advance_q;
  logic [TIME_W-1:0] start_edge_q;
  logic [PERIOD_W-1:0] period_q;
  logic [TIME_W-1:0] base_q;

  segment_t current_q;
  segment_t next_q;
  logic [SEG_ADDR_W-1:0] index_q;
  logic [REGION_W-1:0] region_first_q;
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W:0] phase_next_q;
  logic [PHASE_W:0] bound_q;
  logic [REGION_W-1:0] region_next_q;
  logic [REGION_W-1:0] region_before_q;
  logic last_q;
  logic more_q;

  logic [TIME_W-1:0] ready_edge_q;
  logic [TIME_W-1:0] slot_edge_q;
  logic [TIME_W-1:0] bound_edge_q;
  logic [TIME_W-1:0] window_end_q;
  logic [TIME_W-1:0] start_lead_q;
  logic reach_before_q;
  logic reach_next_q;
  logic late_q;
  logic [GAP_W-1:0] lead_q;
  logic [REGION_W-1:0] other_q;
  logic two_q;
  logic three_q;
  logic spaced_q;
  logic edge_spaced_q;

  logic start;
  logic leave;
  logic preparing;
  logic ready;
  logic due;
  logic resolve_clear;
  logic resolve_late;
  logic resolve_spacing;
  logic resolve_wait;
  logic at_slot_edge;
  logic skip_at_slot_edge;
  logic slot_now;
  logic resolved;
  logic last_segment;
  logic [PHASE_W:0] mult_phase;
  logic [TIME_W-1:0] mult_edge;
  logic [TIME_W-1:0] lead_full;
  logic [TIME_W-1:0] window_excess;
  logic [TIME_W-1:0] window_early;
  logic before_differs;
  logic next_differs;
  logic three_now;
  logic [GAP_W:0] reach_plain;
  logic [GAP_W:0] reach_after_strobe;
  logic [GAP_W:0] gap_after;

  // Edge counter, the number of the coming edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Step outcomes at the coming edge
  assign start = rise && (state_d == ST_LOCKED);
  assign leave = (state_q == ST_LOCKED) && (state_d != ST_LOCKED);
  assign preparing = walk_q && !wait_q;
  // A rising edge accepted at the coming edge cuts the step short whichever state it leads to
  assign ready = preparing && (count_q == '0) && !rise;
  assign due = (now_q == slot_edge_q);

  assign resolve_clear = ready && !current_q.fire;
  assign resolve_late = ready && current_q.fire && late_q;
  assign resolve_spacing = ready && current_q.fire && !late_q && !spaced_q;
  assign resolve_wait = ready && current_q.fire && !late_q && spaced_q;

  // Second check at the slot edge, which may be the ready edge itself
  assign at_slot_edge = (resolve_wait || (walk_q && wait_q && !rise)) && due;
  assign skip_at_slot_edge = at_slot_edge && (completing || !edge_spaced_q);
  assign slot_now = at_slot_edge && !completing && edge_spaced_q;
  assign resolved = resolve_clear || resolve_spacing || resolve_late || at_slot_edge;

  // Walk control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q       <= 1'b0;
      wait_q       <= 1'b0;
      count_q      <= '0;
      advance_q    <= ADVANCE_START;
      start_edge_q <= '0;
      period_q     <= '0;
    end else if (start) begin
      walk_q       <= 1'b1;
      wait_q       <= 1'b0;
      count_q      <= AtFetch;
      advance_q    <= ADVANCE_START;
      start_edge_q <= now_q;
      period_q     <= period_d;
    end else if (leave) begin
      walk_q <= 1'b0;
      wait_q <= 1'b0;
    end else if (resolved) begin
      wait_q  <= 1'b0;
      count_q <= AtFetch;
      if (current_q.fire && more_q) begin
        advance_q <= ADVANCE_SLOT;
      end else if (last_q) begin
        walk_q <= 1'b0;
      end else begin
        advance_q <= ADVANCE_SEGMENT;
      end
    end else if (resolve_wait) begin
      wait_q <= 1'b1;
    end else if (preparing && (count_q != '0)) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Entry reads: entry 0, entry 1 and the last segment for a new walk, the entry after the next
  // one for a new segment
  always_comb begin
    table_read = 1'b0;
    table_addr = '0;
    if (preparing && (count_q == AtFetch)) begin
      table_read = (advance_q != ADVANCE_SLOT);
      table_addr = (advance_q == ADVANCE_SEGMENT) ? index_q + SEG_ADDR_W'(2) : '0;
    end else if (preparing && (count_q == AtFirst) && (advance_q == ADVANCE_START)) begin
      table_read = 1'b1;
      table_addr = SEG_ADDR_W'(1);
    end else if (preparing && (count_q == AtSecond) && (advance_q == ADVANCE_START)) begin
      table_read = 1'b1;
      table_addr = last_index;
    end
  end

  // Current and next entry, the region before, slot phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q       <= '0;
      next_q          <= '0;
      index_q         <= '0;
      region_first_q  <= '0;
      region_before_q <= '0;
      phase_q         <= '0;
      base_q          <= '0;
      ready_edge_q    <= '0;
    end else if (preparing) begin
      if (count_q == AtFetch) begin
        ready_edge_q <= now_q + TIME_W'(STEP_EDGES - 1);
        case (advance_q)
          ADVANCE_START: begin
            index_q <= '0;
            base_q  <= start_edge_q + {{(TIME_W - OFFSET_W) {offset[OFFSET_W-1]}}, offset};
          end
          ADVANCE_SLOT: begin
            phase_q <= phase_next_q[PHASE_W-1:0];
          end
          default: begin
            current_q       <= next_q;
            region_before_q <= current_q.region;
            index_q         <= index_q + 1'b1;
            phase_q         <= next_q.start;
          end
        endcase
      end

      if ((count_q == AtFirst) && (advance_q == ADVANCE_START)) begin
        current_q      <= table_data;
        region_first_q <= table_data.region;
        phase_q        <= table_data.start;
      end

      if (((count_q == AtFirst) && (advance_q == ADVANCE_SEGMENT)) ||
          ((count_q == AtSecond) && (advance_q == ADVANCE_START))) begin
        next_q <= table_data;
      end

      if ((count_q == AtBound) && (advance_q == ADVANCE_START)) begin
        region_before_q <= table_data.region;
      end
    end
  end

  // Segment bound, the region after it and the next slot phase
  assign last_segment = current_q.last || (index_q == LastEntry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_q       <= '0;
      region_next_q <= '0;
      last_q        <= 1'b0;
      phase_next_q  <= '0;
      more_q        <= 1'b0;
    end else if (preparing) begin
      if (count_q == AtBound) begin
        bound_q       <= last_segment ? PhaseEnd : {1'b0, next_q.start};
        region_next_q <= last_segment ? region_first_q : next_q.region;
        last_q        <= last_segment;
        phase_next_q  <= {1'b0, phase_q} + {1'b0, current_q.step};
      end
      if (count_q == AtMore) begin
        more_q <= (current_q.step != '0) && (phase_next_q < bound_q);
      end
    end
  end

  // Slot edge and bound edge
  assign mult_phase = (count_q == AtMore) ? bound_q : {1'b0, phase_q};

  kl_sc_edge_mult u_mult (
      .clk      (clk),
      .phase    (mult_phase),
      .period   (period_q),
      .base     (base_q),
      .edge_time(mult_edge)
  );

  // Late, lead over the ready edge and both ends of the landing window
  // Differences of edge numbers are taken modulo 2^32, and every edge compared lies within 2^28
  // of the ready edge, so the sign bit tells the order. The segment's start edge is the bound edge
  // of the step before, or the walk's base for entry 0, and we keep it with the lead added.
  assign lead_full = slot_edge_q - ready_edge_q;
  assign window_excess = window_end_q - bound_edge_q;
  assign window_early = slot_edge_q - start_lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_lead_q <= '0;
    end else if (preparing) begin
      if ((count_q == AtFetch) && (advance_q == ADVANCE_SEGMENT)) begin
        start_lead_q <= bound_edge_q + TIME_W'(landing_lead);
      end
      if ((count_q == AtFirst) && (advance_q == ADVANCE_START)) begin
        start_lead_q <= base_q + TIME_W'(landing_lead);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_edge_q    <= '0;
      bound_edge_q   <= '0;
      window_end_q   <= '0;
      late_q         <= 1'b0;
      lead_q         <= '0;
      reach_before_q <= 1'b0;
      reach_next_q   <= 1'b0;
    end else if (preparing) begin
      if (count_q == AtSlotEdge) begin
        slot_edge_q <= mult_edge;
      end
      if (count_q == AtBoundEdge) begin
        bound_edge_q   <= mult_edge;
        window_end_q   <= slot_edge_q + TIME_W'(landing_window);
        late_q         <= lead_full[TIME_W-1];
        lead_q         <= (lead_full[TIME_W-1:GAP_W] == '0) ? lead_full[GAP_W-1:0] : LeadMax;
        reach_before_q <= window_early[TIME_W-1];
      end
      if (count_q == AtReach) begin
        reach_next_q <= !window_excess[TIME_W-1];
      end
    end
  end

  // Regions: the own one and those of the segments reached, at most two of them told apart
  assign before_differs = reach_before_q && (region_before_q != current_q.region);
  assign next_differs = reach_next_q && (region_next_q != current_q.region);
  assign three_now = before_differs && next_differs && (region_before_q != region_next_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_q <= '0;
      two_q   <= 1'b0;
      three_q <= 1'b0;
    end else if (preparing && (count_q == AtRegions)) begin
      other_q <= before_differs ? region_before_q : region_next_q;
      two_q   <= (before_differs || next_differs) && !three_now;
      three_q <= three_now;
    end
  end

  // Spacing at the ready edge, one edge ahead: the slot edge less the last strobe, against
  // SLOT_MIN. A completion strobe at the ready edge itself does not count here, the slot edge check
  // sees it.
  assign reach_plain = (GAP_W + 1)'(lead_q) + (GAP_W + 1)'(gap) + 1'b1;
  assign reach_after_strobe = (GAP_W + 1)'(lead_q) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spaced_q <= 1'b0;
    end else if (strobe) begin
      spaced_q <= reach_after_strobe >= (GAP_W + 1)'(slot_min);
    end else begin
      spaced_q <= reach_plain >= (GAP_W + 1)'(slot_min);
    end
  end

  // Spacing at the coming edge, one edge ahead, for the slot edge check. The walk runs only while
  // Locked and a rising edge restarts it, so SLOT_MIN never changes at the edge before a slot edge.
  assign gap_after = (GAP_W + 1)'(gap) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_spaced_q <= 1'b0;
    end else begin
      edge_spaced_q <= !strobe && (gap_after >= (GAP_W + 1)'(slot_min));
    end
  end

  // The walk takes the start phase from the entry as it arrives and never reads reserved bits
  logic unused_entry;
  assign unused_entry  = ^{current_q.reserved, current_q.start};

  assign slot          = slot_now;
  assign slot_phase    = phase_q;
  assign region        = current_q.region;
  assign region_other  = other_q;
  assign two_regions   = two_q;
  assign three_regions = three_q;
  assign fire_clear    = resolve_clear;
  assign late          = resolve_late;
  assign spacing       = resolve_spacing || skip_at_slot_edge;
  assign missed        = start && walk_q;

endmodule
