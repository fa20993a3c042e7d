// kl_xc_regs at its shipped size with every interface signal on a port, for equivalence proofs
module kl_xc_regs_ports
  import kl_xc_pkg::*;
#(
    parameter int LANES        = XC_LANES,
    parameter int CODE_ENTRIES = kl_xc_pkg::CODE_ENTRIES,
    parameter int INDEX_W      = $clog2(CODE_ENTRIES)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [   XC_ADDR_W-1:0] paddr_i,
    input  logic [   XC_DATA_W-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [   XC_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,
    output logic                    code_en_q,
    output logic                    code_en_d,
    output logic [      SPAN_W-1:0] span_q,
    output logic [      SPAN_W-1:0] span_d,
    output logic                    mon_en_q,
    output logic                    seq_clear,
    output logic                    table_we,
    output logic [     INDEX_W-1:0] table_waddr,
    output logic [     DELAY_W-1:0] table_wdata,
    output logic [     INDEX_W-1:0] table_raddr,
    input  logic [     DELAY_W-1:0] table_rdata,
    input  logic [     INDEX_W-1:0] seq_index,
    input  logic [     DELAY_W-1:0] next_delay,
    output logic [MON_WINDOW_W-1:0] mon_window,
    output logic [     MON_K_W-1:0] mon_k,
    output logic [   MON_MIN_W-1:0] mon_min,
    input  logic [       LANES-1:0] fwd,
    input  logic [       LANES-1:0] early,
    input  logic                    shot,
    input  logic                    window_done,
    input  logic                    flag_now,
    input  logic                    undecided_now,
    input  logic [   MON_CNT_W-1:0] peak,
    input  logic [   MON_BIN_W-1:0] peak_bin,
    input  logic [   MON_CNT_W-1:0] mean,
    input  logic [   MON_CNT_W-1:0] excess,
    input  logic [ MON_TOTAL_W-1:0] total_a,
    input  logic [ MON_TOTAL_W-1:0] total_b,
    input  logic [MON_WINDOW_W-1:0] shots_a,
    input  logic [MON_WINDOW_W-1:0] shots_b,
    input  logic                    flag,
    input  logic                    undecided,
    input  logic                    window_open
);

  kl_xc_cfg_if #(.CODE_ENTRIES(CODE_ENTRIES)) u_cfg_if ();
  kl_xc_stat_if #(.LANES(LANES)) u_stat_if ();
  kl_xc_mon_if u_mon_if ();

  // Inputs
  assign u_cfg_if.table_rdata   = table_rdata;
  assign u_cfg_if.seq_index     = seq_index;
  assign u_cfg_if.next_delay    = next_delay;
  assign u_stat_if.fwd          = fwd;
  assign u_stat_if.early        = early;
  assign u_stat_if.shot         = shot;
  assign u_mon_if.window_done   = window_done;
  assign u_mon_if.flag_now      = flag_now;
  assign u_mon_if.undecided_now = undecided_now;
  assign u_mon_if.peak          = peak;
  assign u_mon_if.peak_bin      = peak_bin;
  assign u_mon_if.mean          = mean;
  assign u_mon_if.excess        = excess;
  assign u_mon_if.total_a       = total_a;
  assign u_mon_if.total_b       = total_b;
  assign u_mon_if.shots_a       = shots_a;
  assign u_mon_if.shots_b       = shots_b;
  assign u_mon_if.flag          = flag;
  assign u_mon_if.undecided     = undecided;
  assign u_mon_if.window_open   = window_open;

  kl_xc_regs #(
      .LANES       (LANES),
      .CODE_ENTRIES(CODE_ENTRIES)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .cfg      (u_cfg_if),
      .stat     (u_stat_if),
      .mon      (u_mon_if)
  );

  // Outputs
  assign code_en_q   = u_cfg_if.code_en_q;
  assign code_en_d   = u_cfg_if.code_en_d;
  assign span_q      = u_cfg_if.span_q;
  assign span_d      = u_cfg_if.span_d;
  assign mon_en_q    = u_cfg_if.mon_en_q;
  assign seq_clear   = u_cfg_if.seq_clear;
  assign table_we    = u_cfg_if.table_we;
  assign table_waddr = u_cfg_if.table_waddr;
  assign table_wdata = u_cfg_if.table_wdata;
  assign table_raddr = u_cfg_if.table_raddr;
  assign mon_window  = u_cfg_if.mon_window;
  assign mon_k       = u_cfg_if.mon_k;
  assign mon_min     = u_cfg_if.mon_min;

endmodule
