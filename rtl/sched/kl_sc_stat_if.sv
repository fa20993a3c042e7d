// Events counted by the register file, credit read-back and the frame log head
interface kl_sc_stat_if;
  import kl_sc_pkg::*;

  // One-edge events at the coming edge
  logic strobe;
  logic fired;
  logic denied;
  logic late;
  logic spacing;
  logic missed;
  logic fill;
  logic emission;
  logic missing;
  logic unexpected;
  logic log_push;
  logic log_overflow;

  // Planner state for STATUS
  logic                   active_bank;
  logic                   swap_pending;
  logic                   completing;
  logic [ID_W-1:0]        next_id;

  // Frame log head, valid while the level is not zero
  log_entry_t             log_head;
  logic [LOG_LEVEL_W-1:0] log_level;

  // Credits
  logic signed [CREDIT_W-1:0] global_credit;
  logic signed [CREDIT_W-1:0] region_credit[REGIONS];

  modport planner(
      output strobe, output fired, output denied, output late, output spacing, output missed,
      output fill, output log_push, output log_overflow, output active_bank, output swap_pending,
      output completing, output next_id, output log_head, output log_level
  );
  modport emit(output emission, output missing, output unexpected);
  modport governor(output global_credit, output region_credit);
  modport regs(
      input strobe, input fired, input denied, input late, input spacing, input missed,
      input fill, input emission, input missing, input unexpected, input log_push,
      input log_overflow, input active_bank, input swap_pending, input completing,
      input next_id, input log_head, input log_level, input global_credit, input region_credit
  );
endinterface
