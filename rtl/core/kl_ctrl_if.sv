// Control and shadow parameters from the register file
interface kl_ctrl_if;
  import kl_pkg::*;

  logic                 enable;
  kl_param_t            shadow;
  logic                 init_done;
  logic                 frame_open;
  logic                 processing;
  logic [TOKEN_DEPTH:0] tokens;

  modport regs(
      output enable, output shadow, input init_done, input frame_open, input processing,
      input tokens
  );
  modport use_(input enable, input shadow);
endinterface
