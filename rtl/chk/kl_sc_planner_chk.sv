// Assertions of the slot planner, bound into kl_sc_planner
module kl_sc_planner_chk
  import kl_sc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          shot_strobe_o,
    input logic        [       ID_W-1:0] shot_id_o,
    input logic                          fire_o,
    input lock_state_e                   state_q,
    input lock_state_e                   state_d,
    input logic                          permit,
    input logic        [   REGION_W-1:0] region,
    input logic        [   REGION_W-1:0] region_other,
    input logic                          two_regions,
    input logic                          three_regions,
    input logic        [ SLOT_MIN_W-1:0] slot_min,
    input logic        [    SHOTS_W-1:0] frame_shots,
    input logic                          strobe,
    input logic                          walk_slot,
    input logic                          fill,
    input logic                          fire_clear,
    input logic                          completing,
    input logic                          fired,
    input logic                          denied,
    input logic                          log_push,
    input logic        [LOG_COUNT_W-1:0] log_fired,
    input logic        [LOG_COUNT_W-1:0] log_denied,
    input logic        [LOG_COUNT_W-1:0] log_filled,
    input logic        [LOG_LEVEL_W-1:0] log_level,
    input logic                          active_bank,
    input logic        [   SEGMENTS-1:0] active_last,
    input logic        [ SEG_ADDR_W-1:0] last_index,
    input logic                          table_read,
    input logic                          port_read,
    input logic                          port_write,
    input logic        [            1:0] ram_en,
    input logic        [            1:0] ram_we
);

  localparam int SinceW = SLOT_MIN_W + 1;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic [SinceW-1:0] since_q;
  logic [SLOT_MIN_W-1:0] slot_min_q;
  logic [ID_W-1:0] id_q;
  logic [SHOTS_W-1:0] held_q;
  logic [SHOTS_W-1:0] size_q;
  logic [SHOTS_W-1:0] size_now;
  logic [LOG_COUNT_W-1:0] fired_q;
  logic [LOG_COUNT_W-1:0] denied_q;
  logic [LOG_COUNT_W-1:0] filled_q;
  logic [SLOT_MIN_W-1:0] slot_min_floor;
  logic group_end;
  logic open_after;
  logic running_q;

  assign slot_min_floor = (slot_min < SLOT_MIN_W'(SLOT_MIN_FLOOR)) ? SLOT_MIN_W'(SLOT_MIN_FLOOR) :
      slot_min;

  // Edges between the strobes seen at the port, and SLOT_MIN as it stood before each strobe's edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q    <= SinceMax;
      slot_min_q <= SLOT_MIN_W'(SLOT_MIN_FLOOR);
      id_q       <= '0;
    end else begin
      slot_min_q <= slot_min_floor;
      if (shot_strobe_o) begin
        since_q <= SinceW'(1);
        id_q    <= id_q + 1'b1;
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // Our own count of each group, its size taken before its first strobe
  assign size_now = (held_q != '0) ? size_q : (frame_shots == '0) ? SHOTS_W'(1) : frame_shots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      size_q   <= '0;
      fired_q  <= '0;
      denied_q <= '0;
      filled_q <= '0;
    end else if (strobe) begin
      size_q   <= size_now;
      held_q   <= (held_q + 1'b1 == size_now) ? '0 : held_q + 1'b1;
      fired_q  <= (held_q + 1'b1 == size_now) ? '0 : fired_q + LOG_COUNT_W'(fired);
      denied_q <= (held_q + 1'b1 == size_now) ? '0 : denied_q + LOG_COUNT_W'(denied);
      filled_q <= (held_q + 1'b1 == size_now) ? '0 : filled_q + LOG_COUNT_W'(fill);
    end
  end

  // Our own view of a running completion: from the edge after a FIRE-clear segment or a state
  // leaving Locked finds a group partly filled, up to and including the group's last strobe
  assign group_end  = strobe && (held_q + 1'b1 == size_now);
  assign open_after = strobe ? !group_end : (held_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (running_q) begin
      running_q <= !group_end;
    end else begin
      running_q <= (fire_clear || ((state_q == ST_LOCKED) && (state_d != ST_LOCKED))) && open_after;
    end
  end

  // Strobes
  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) shot_strobe_o |-> since_q >= SinceW'(slot_min_q))
  else $error("strobe %0d edges after the one before, SLOT_MIN %0d", since_q, slot_min_q);

  a_strobe_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      shot_strobe_o |=> !shot_strobe_o [* (SLOT_MIN_FLOOR - 1)]);

  a_strobe_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_slot && fill));

  a_slot_not_completing :
  assert property (@(posedge clk) disable iff (!rst_n) walk_slot |-> !running_q);

  a_fill_completing :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> running_q);

  a_completing_status :
  assert property (@(posedge clk) disable iff (!rst_n) completing == running_q);

  a_strobe_id :
  assert property (@(posedge clk) disable iff (!rst_n) shot_strobe_o |-> shot_id_o == id_q);

  a_idle_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shot_strobe_o |-> (shot_id_o == '0) && !fire_o);

  // Fire
  a_fire_with_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) fire_o |-> shot_strobe_o);

  a_fire_locked :
  assert property (@(posedge clk) disable iff (!rst_n) fire_o |-> $past(
      (state_q == ST_LOCKED) && (state_d == ST_LOCKED) && permit
  ));

  a_fire_walk_only :
  assert property (@(posedge clk) disable iff (!rst_n) fired |-> walk_slot);

  // Regions of a walk slot
  a_three_regions_denied :
  assert property (@(posedge clk) disable iff (!rst_n) walk_slot && three_regions |-> !fired);

  a_two_regions_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_slot && two_regions |-> region_other != region);

  a_regions_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_slot |-> !(two_regions && three_regions));

  // Last segment of the active bank, from our own search of its LAST bits
  logic [SEG_ADDR_W-1:0] first_last;
  logic [SEG_ADDR_W-1:0] first_last_q;

  always_comb begin
    first_last = SEG_ADDR_W'(SEGMENTS - 1);
    for (int entry = SEGMENTS - 1; entry >= 0; entry--) begin
      if (active_last[entry]) begin
        first_last = SEG_ADDR_W'(entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_last_q <= SEG_ADDR_W'(SEGMENTS - 1);
    end else begin
      first_last_q <= first_last;
    end
  end

  a_last_index :
  assert property (@(posedge clk) disable iff (!rst_n) last_index == first_last_q);

  // Segment table banks
  a_walk_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_en[active_bank] == table_read) && !ram_we[active_bank]);

  a_port_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_en[!active_bank] == (port_read || port_write)) && (ram_we[!active_bank] == port_write));

  a_port_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(port_read && port_write));

  // Groups and the frame log
  a_log_level :
  assert property (@(posedge clk) disable iff (!rst_n) log_level <= LOG_LEVEL_W'(LOG_DEPTH));

  a_group_size :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q == '0) || (held_q < size_q));

  a_group_push :
  assert property (@(posedge clk) disable iff (!rst_n) log_push <-> (strobe && (held_q + 1'b1 == size_now)));

  a_group_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_push |-> (log_fired == fired_q + LOG_COUNT_W'(fired)) &&
      (log_denied == denied_q + LOG_COUNT_W'(denied)) &&
      (log_filled == filled_q + LOG_COUNT_W'(fill)) &&
      (log_fired + log_denied + log_filled == LOG_COUNT_W'(size_now)));

endmodule
