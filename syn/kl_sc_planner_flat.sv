// Flat-port wrapper of kl_sc_planner for lint and synthesis
module kl_sc_planner_flat
  import kl_sc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cfg_swap,
    input  logic                          cfg_log_pop,
    input  sched_cfg_t                    cfg_active,
    input  lock_state_e                   track_state_q,
    input  lock_state_e                   track_state_d,
    input  logic                          track_rise,
    input  logic        [   PERIOD_W-1:0] track_period_d,
    input  logic        [    GROUP_W-1:0] track_period_count_q,
    output logic                          slot_slot,
    output logic        [   REGION_W-1:0] slot_region,
    output logic        [   REGION_W-1:0] slot_region_next,
    output logic                          slot_two_regions,
    input  logic                          slot_permit,
    output logic                          slot_fired,
    output logic                          stat_strobe,
    output logic                          stat_fired,
    output logic                          stat_denied,
    output logic                          stat_late,
    output logic                          stat_spacing,
    output logic                          stat_missed,
    output logic                          stat_fill,
    output logic                          stat_log_push,
    output logic                          stat_log_overflow,
    output logic                          stat_active_bank,
    output logic                          stat_swap_pending,
    output logic                          stat_completing,
    output logic        [       ID_W-1:0] stat_next_id,
    output log_entry_t                    stat_log_head,
    output logic        [LOG_LEVEL_W-1:0] stat_log_level,
    input  logic                          table_read,
    input  logic                          table_write,
    input  logic        [ SEG_ADDR_W-1:0] table_addr,
    input  logic        [      SEG_W-1:0] table_wdata,
    output logic        [      SEG_W-1:0] table_rdata,
    output logic                          shot_strobe_o,
    output logic        [       ID_W-1:0] shot_id_o,
    output logic                          fire_o
);

  kl_sc_cfg_if u_cfg_if ();
  kl_sc_track_if u_track_if ();
  kl_sc_slot_if u_slot_if ();
  kl_sc_stat_if u_stat_if ();
  kl_sc_table_if u_table_if ();

  // Inputs
  assign u_cfg_if.swap             = cfg_swap;
  assign u_cfg_if.log_pop          = cfg_log_pop;
  assign u_cfg_if.active           = cfg_active;
  assign u_track_if.state_q        = track_state_q;
  assign u_track_if.state_d        = track_state_d;
  assign u_track_if.rise           = track_rise;
  assign u_track_if.period_d       = track_period_d;
  assign u_track_if.period_count_q = track_period_count_q;
  assign u_slot_if.permit          = slot_permit;
  assign u_table_if.read           = table_read;
  assign u_table_if.write          = table_write;
  assign u_table_if.addr           = table_addr;
  assign u_table_if.wdata          = table_wdata;

  kl_sc_planner u_planner (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (u_cfg_if),
      .track        (u_track_if),
      .slot         (u_slot_if),
      .stat         (u_stat_if),
      .table_port   (u_table_if),
      .shot_strobe_o(shot_strobe_o),
      .shot_id_o    (shot_id_o),
      .fire_o       (fire_o)
  );

  // Outputs
  assign slot_slot         = u_slot_if.slot;
  assign slot_region       = u_slot_if.region;
  assign slot_region_next  = u_slot_if.region_next;
  assign slot_two_regions  = u_slot_if.two_regions;
  assign slot_fired        = u_slot_if.fired;
  assign stat_strobe       = u_stat_if.strobe;
  assign stat_fired        = u_stat_if.fired;
  assign stat_denied       = u_stat_if.denied;
  assign stat_late         = u_stat_if.late;
  assign stat_spacing      = u_stat_if.spacing;
  assign stat_missed       = u_stat_if.missed;
  assign stat_fill         = u_stat_if.fill;
  assign stat_log_push     = u_stat_if.log_push;
  assign stat_log_overflow = u_stat_if.log_overflow;
  assign stat_active_bank  = u_stat_if.active_bank;
  assign stat_swap_pending = u_stat_if.swap_pending;
  assign stat_completing   = u_stat_if.completing;
  assign stat_next_id      = u_stat_if.next_id;
  assign stat_log_head     = u_stat_if.log_head;
  assign stat_log_level    = u_stat_if.log_level;
  assign table_rdata       = u_table_if.rdata;

endmodule
