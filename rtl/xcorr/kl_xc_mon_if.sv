// Window results from the monitor to the register file
interface kl_xc_mon_if;
  import kl_xc_pkg::*;

  // High in the cycle before the edge at which the latches below change
  logic                    window_done;
  logic                    flag_now;
  logic                    undecided_now;

  // Latches of the last window
  logic [   MON_CNT_W-1:0] peak;
  logic [   MON_BIN_W-1:0] peak_bin;
  logic [   MON_CNT_W-1:0] mean;
  logic [   MON_CNT_W-1:0] excess;
  logic [ MON_TOTAL_W-1:0] total_a;
  logic [ MON_TOTAL_W-1:0] total_b;
  logic [MON_WINDOW_W-1:0] shots_a;
  logic [MON_WINDOW_W-1:0] shots_b;
  logic                    flag;
  logic                    undecided;
  logic                    window_open;

  modport mon(
      output window_done,
      output flag_now,
      output undecided_now,
      output peak,
      output peak_bin,
      output mean,
      output excess,
      output total_a,
      output total_b,
      output shots_a,
      output shots_b,
      output flag,
      output undecided,
      output window_open
  );
  modport regs(
      input window_done,
      input flag_now,
      input undecided_now,
      input peak,
      input peak_bin,
      input mean,
      input excess,
      input total_a,
      input total_b,
      input shots_a,
      input shots_b,
      input flag,
      input undecided,
      input window_open
  );
endinterface
