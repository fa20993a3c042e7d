// Head of the frame token queue, read by the record formatter
interface kl_token_if;
  import kl_pkg::*;

  logic                          head_valid;
  kl_token_t                     head;
  logic [LANES-1:0][STAT_W-1:0]  head_drops;
  logic [LANES-1:0]              head_hot;
  kl_shot_flags_t                head_flags;
  logic                          pop;
  logic                          run_take;
  logic [LANES-1:0][STAT_W-1:0]  run_drops;
  logic [LANES-1:0]              run_hot;
  logic [TOKEN_DEPTH:0]          count;

  modport seq(
      output head_valid, output head, output head_drops, output head_hot, output head_flags,
      output run_drops, output run_hot, output count, input pop, input run_take
  );
  modport fmt(
      input head_valid, input head, input head_drops, input head_hot, input head_flags,
      input run_drops, input run_hot, input count, output pop, output run_take
  );
endinterface
