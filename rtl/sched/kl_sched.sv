// Eye-safety shot scheduler with flat ports around the synchronizer, the mirror phase tracker, the
// slot planner, the energy governor, the emission monitor and the register file. The units talk
// through the interfaces declared here, so this file only wires them.
module kl_sched
  import kl_sc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 mirror_sense_i,
    input  logic                 mirror_ok_i,
    input  logic                 emit_toggle_i,
    output logic                 shot_strobe_o,
    output logic [     ID_W-1:0] shot_id_o,
    output logic                 fire_o,
    output logic                 laser_arm_o,
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [SC_ADDR_W-1:0] paddr_i,
    input  logic [SC_DATA_W-1:0] pwdata_i,
    input  logic [          3:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic [SC_DATA_W-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    output logic                 irq_o
);
  localparam int SYNC_SENSE = 0;
  localparam int SYNC_OK = 1;
  localparam int SYNC_TOGGLE = 2;
  localparam int SYNC_W = 3;

  // Unit interfaces
  kl_sc_cfg_if u_cfg_if ();
  kl_sc_track_if u_track_if ();
  kl_sc_slot_if u_slot_if ();
  kl_sc_stat_if u_stat_if ();
  kl_sc_table_if u_table_if ();

  // Asynchronous inputs
  logic [SYNC_W-1:0] async_levels;
  logic [SYNC_W-1:0] seen_levels;

  always_comb begin
    async_levels              = '0;
    async_levels[SYNC_SENSE]  = mirror_sense_i;
    async_levels[SYNC_OK]     = mirror_ok_i;
    async_levels[SYNC_TOGGLE] = emit_toggle_i;
  end

  kl_sync #(
      .WIDTH(SYNC_W)
  ) u_sync (
      .clk(clk),
      .d_i(async_levels),
      .q_o(seen_levels)
  );

  // Mirror phase tracker
  kl_sc_tracker u_tracker (
      .clk    (clk),
      .rst_n  (rst_n),
      .sense_i(seen_levels[SYNC_SENSE]),
      .ok_i   (seen_levels[SYNC_OK]),
      .cfg    (u_cfg_if),
      .slot   (u_slot_if),
      .track  (u_track_if)
  );

  // Slot planner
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

  // Energy governor
  kl_sc_governor u_governor (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (u_cfg_if),
      .slot (u_slot_if),
      .stat (u_stat_if)
  );

  // Emission monitor
  kl_sc_emit u_emit (
      .clk     (clk),
      .rst_n   (rst_n),
      .toggle_i(seen_levels[SYNC_TOGGLE]),
      .cfg     (u_cfg_if),
      .track   (u_track_if),
      .slot    (u_slot_if),
      .stat    (u_stat_if)
  );

  // Register file
  kl_sc_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pprot_i   (pprot_i),
      .prdata_o  (prdata_o),
      .pready_o  (pready_o),
      .pslverr_o (pslverr_o),
      .cfg       (u_cfg_if),
      .track     (u_track_if),
      .stat      (u_stat_if),
      .table_port(u_table_if),
      .irq_o     (irq_o)
  );

  assign laser_arm_o = u_track_if.arm_q;

endmodule
