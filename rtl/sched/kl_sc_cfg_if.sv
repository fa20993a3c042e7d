// Settings and control pulses from the register file
interface kl_sc_cfg_if;
  import kl_sc_pkg::*;

  // CTRL as it stands before the coming edge, and its one-edge pulses at the coming edge
  logic       enable_q;
  logic       enable_d;
  logic       fault_clear;
  logic       swap;
  logic       stat_clear;
  logic       log_pop;

  // Tracker settings in effect
  track_cfg_t track;

  // Shadowed settings in effect (the active copy), loaded at the edges the tracker names
  sched_cfg_t active;
  logic       load;

  // The shadow as it stands before the coming edge, the active copy after an edge with load
  sched_cfg_t shadow;

  modport regs(
      output enable_q, output enable_d, output fault_clear, output swap, output stat_clear,
      output log_pop, output track, output active, output shadow, input load
  );
  modport tracker(
      input enable_q, input enable_d, input fault_clear, input track, output load
  );
  modport planner(input enable_q, input enable_d, input swap, input log_pop, input active);
  modport governor(input active, input shadow, input load);
  modport emit(input active);
endinterface
