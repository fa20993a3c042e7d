// Slot planner of the shot scheduler: the segment table walk, the strobes and the frame groups.
// The walk turns each slot of the active bank into an edge and asks the governor for a permit at
// that edge. A slot fires when it has at most two regions, the credits permit it and the state is
// Locked before and after its edge. The groups, their completion and the frame log see every
// strobe, and APB reaches the idle bank through the table port.
module kl_sc_planner
  import kl_sc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           kl_sc_cfg_if.planner              cfg,
           kl_sc_track_if.user               track,
           kl_sc_slot_if.planner             slot,
           kl_sc_stat_if.planner             stat,
           kl_sc_table_if.planner            table_port,
    output logic                             shot_strobe_o,
    output logic                  [ID_W-1:0] shot_id_o,
    output logic                             fire_o
);

  localparam int GapW = SLOT_MIN_W + 1;
  localparam logic [SLOT_MIN_W-1:0] SlotMinFloor = SLOT_MIN_W'(SLOT_MIN_FLOOR);

  logic [SLOT_MIN_W-1:0] slot_min;
  logic locked_q;
  logic leave;
  logic walk_slot;
  logic three_regions;
  logic fired;
  logic fire_clear;
  logic strobe;
  logic completing;
  logic [GapW-1:0] gap;
  logic [PHASE_W-1:0] slot_phase;

  logic table_read;
  logic [SEG_ADDR_W-1:0] table_addr;
  segment_t table_data;
  logic [SEG_ADDR_W-1:0] last_index;

  // Settings and state
  assign slot_min = (cfg.active.slot_min < SlotMinFloor) ? SlotMinFloor : cfg.active.slot_min;
  assign locked_q = (track.state_q == ST_LOCKED);
  assign leave = locked_q && (track.state_d != ST_LOCKED);

  // Fire
  assign fired = walk_slot && !three_regions && locked_q && (track.state_d == ST_LOCKED)
      && slot.permit;

  kl_sc_walk #(
      .GAP_W(GapW)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .state_q       (track.state_q),
      .state_d       (track.state_d),
      .rise          (track.rise),
      .period_d      (track.period_d),
      .offset        (cfg.active.offset),
      .slot_min      (slot_min),
      .landing_window(cfg.active.landing_window),
      .landing_lead  (cfg.active.landing_lead),
      .completing    (completing),
      .strobe        (strobe),
      .gap           (gap),
      .table_read    (table_read),
      .table_addr    (table_addr),
      .table_data    (table_data),
      .last_index    (last_index),
      .slot          (walk_slot),
      .slot_phase    (slot_phase),
      .region        (slot.region),
      .region_other  (slot.region_other),
      .two_regions   (slot.two_regions),
      .three_regions (three_regions),
      .fire_clear    (fire_clear),
      .late          (stat.late),
      .spacing       (stat.spacing),
      .missed        (stat.missed)
  );

  kl_sc_group #(
      .GAP_W(GapW)
  ) u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_slot    (walk_slot),
      .fired        (fired),
      .slot_phase   (slot_phase),
      .fire_clear   (fire_clear),
      .leave        (leave),
      .disabled     (track.state_d == ST_OFF),
      .rise         (track.rise),
      .period_count (track.period_count_q),
      .frame_shots  (cfg.active.frame_shots),
      .slot_min     (slot_min),
      .log_pop      (cfg.log_pop),
      .strobe       (strobe),
      .fill         (stat.fill),
      .denied       (stat.denied),
      .gap          (gap),
      .completing   (completing),
      .log_push     (stat.log_push),
      .log_overflow (stat.log_overflow),
      .next_id      (stat.next_id),
      .log_head     (stat.log_head),
      .log_level    (stat.log_level),
      .shot_strobe_o(shot_strobe_o),
      .shot_id_o    (shot_id_o),
      .fire_o       (fire_o)
  );

  kl_sc_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap        (cfg.swap),
      .locked      (locked_q),
      .rise        (track.rise),
      .walk_read   (table_read),
      .walk_addr   (table_addr),
      .walk_data   (table_data),
      .port_read   (table_port.read),
      .port_write  (table_port.write),
      .port_addr   (table_port.addr),
      .port_wdata  (table_port.wdata),
      .port_rdata  (table_port.rdata),
      .last_index  (last_index),
      .active_bank (stat.active_bank),
      .swap_pending(stat.swap_pending)
  );

  assign slot.slot       = walk_slot;
  assign slot.fired      = fired;
  assign stat.strobe     = strobe;
  assign stat.fired      = fired;
  assign stat.completing = completing;

endmodule
