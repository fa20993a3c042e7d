// Shot delay to the lanes, and the pipelined strobe and shot set to the monitor
interface kl_xc_shot_if;
  import kl_xc_pkg::*;

  // Delay of the shot that the events in the lanes' first stage belong to
  logic [DELAY_W-1:0] delay;

  // Strobe in the lanes' second stage, and the set of the shot its events belong to (1 for set B)
  logic               strobe_s2;
  logic               set_s2;

  modport seq(output delay, output strobe_s2, output set_s2);
  modport lane(input delay);
  modport mon(input strobe_s2, input set_s2);
endinterface
