// Control from the register file to the code sequencer and the monitor
interface kl_xc_cfg_if #(
    parameter int CODE_ENTRIES = 256
);
  import kl_xc_pkg::*;
  localparam int IndexW = $clog2(CODE_ENTRIES);

  // CTRL as it stands, and as it will stand after the coming edge
  logic                    code_en_q;
  logic                    code_en_d;
  logic [      SPAN_W-1:0] span_q;
  logic [      SPAN_W-1:0] span_d;
  logic                    mon_en_q;
  logic                    seq_clear;

  // Code table port: write at the coming edge, combinational read
  logic                    table_we;
  logic [      IndexW-1:0] table_waddr;
  logic [     DELAY_W-1:0] table_wdata;
  logic [      IndexW-1:0] table_raddr;
  logic [     DELAY_W-1:0] table_rdata;

  // Sequencer state for STATUS
  logic [      IndexW-1:0] seq_index;
  logic [     DELAY_W-1:0] next_delay;

  // Monitor settings
  logic [MON_WINDOW_W-1:0] mon_window;
  logic [     MON_K_W-1:0] mon_k;
  logic [   MON_MIN_W-1:0] mon_min;

  modport regs(
      output code_en_q,
      output code_en_d,
      output span_q,
      output span_d,
      output mon_en_q,
      output seq_clear,
      output table_we,
      output table_waddr,
      output table_wdata,
      output table_raddr,
      input table_rdata,
      input seq_index,
      input next_delay,
      output mon_window,
      output mon_k,
      output mon_min
  );
  modport seq(
      input code_en_q,
      input code_en_d,
      input span_q,
      input span_d,
      input seq_clear,
      input table_we,
      input table_waddr,
      input table_wdata,
      input table_raddr,
      output table_rdata,
      output seq_index,
      output next_delay
  );
  modport mon(input span_q, input mon_en_q, input mon_window, input mon_k, input mon_min);
endinterface
