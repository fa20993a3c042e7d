// Context of the draining frame, broadcast to the processing units
interface kl_proc_if;
  import kl_pkg::*;

  logic               active;
  logic               start;
  logic               bank;
  logic [FRAME_W-1:0] frame;
  logic [SPAN_W-1:0]  span;
  logic               prev_valid;
  kl_param_t          param;

  modport seq(
      output active, output start, output bank, output frame, output span, output prev_valid,
      output param
  );
  modport use_(
      input active, input start, input bank, input frame, input span, input prev_valid,
      input param
  );
endinterface
