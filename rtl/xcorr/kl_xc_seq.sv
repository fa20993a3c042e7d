// Code sequencer of the correlator, with the code table in flops.
// We compute the delay of the next shot from the state that the coming edge leaves (CTRL after the
// edge, the stepped or cleared index, the table with this edge's write applied) and register it
// into code_delay_o, so the port never lags a write or a strobe. A strobe latches the port value
// it sees as its shot's delay, which is the delay the laser driver fires with. The strobe and shot
// ID run through three stages to match the lanes.
module kl_xc_seq
  import kl_xc_pkg::*;
#(
    parameter int CODE_ENTRIES = 256
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           shot_strobe_i,
    input  logic             [XC_ID_W-1:0] shot_id_i,
    output logic                           shot_strobe_o,
    output logic             [XC_ID_W-1:0] shot_id_o,
    output logic             [DELAY_W-1:0] code_delay_o,
           kl_xc_cfg_if.seq                cfg,
           kl_xc_shot_if.seq               shot,
           kl_xc_stat_if.seq               stat
);

  localparam int IndexW = $clog2(CODE_ENTRIES);

  if (CODE_ENTRIES < 2 || (1 << IndexW) != CODE_ENTRIES) begin : g_entries_check
    $error("CODE_ENTRIES %0d must be a power of two of at least 2", CODE_ENTRIES);
  end

  logic [CODE_ENTRIES-1:0][DELAY_W-1:0] table_q;
  logic [      IndexW-1:0]              index_q;
  logic [     DELAY_W-1:0]              code_delay_q;
  logic [     DELAY_W-1:0]              shot_delay_q;
  logic                                 shot_set_q;
  logic                                 set_s2_q;
  logic [     DELAY_W-1:0]              set_bit;

  logic [      IndexW-1:0]              index_d;
  logic [     DELAY_W-1:0]              entry_d;
  logic [      SPAN_W-1:0]              span_d;
  logic [     DELAY_W-1:0]              span_mask_d;
  logic [     DELAY_W-1:0]              next_delay_d;

  logic                                 strobe_s1_q;
  logic                                 strobe_s2_q;
  logic                                 strobe_s3_q;
  logic [     XC_ID_W-1:0]              id_s1_q;
  logic [     XC_ID_W-1:0]              id_s2_q;
  logic [     XC_ID_W-1:0]              id_s3_q;

  // Code table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (cfg.table_we) begin
      table_q[cfg.table_waddr] <= cfg.table_wdata;
    end
  end

  assign cfg.table_rdata = table_q[cfg.table_raddr];

  // Sequence index
  always_comb begin
    if (cfg.seq_clear) begin
      index_d = '0;
    end else if (shot_strobe_i && cfg.code_en_q) begin
      index_d = index_q + 1'b1;
    end else begin
      index_d = index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
    end else begin
      index_q <= index_d;
    end
  end

  // Next delay of the coming state
  // The table entry at the new index is read with this edge's write bypassed, because the write
  // and the index step land at the same edge as the port update.
  assign entry_d = (cfg.table_we && (cfg.table_waddr == index_d)) ? cfg.table_wdata :
      table_q[index_d];
  assign span_d = span_clamp(cfg.span_d);
  assign span_mask_d = ~({DELAY_W{1'b1}} << span_d);
  assign next_delay_d = cfg.code_en_d ? (entry_d & span_mask_d) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_delay_q <= '0;
    end else begin
      code_delay_q <= next_delay_d;
    end
  end

  // Shot delay, taken from the port as the driver saw it, and its set
  // The port value was masked with the span as it stands now, so the set bit is the top bit of
  // that span. A span of 1 ns gives an empty mask and every shot falls in set A.
  assign set_bit = DELAY_W'(((DELAY_W + 1)'(1) << span_clamp(cfg.span_q)) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shot_delay_q <= '0;
      shot_set_q   <= 1'b0;
    end else if (shot_strobe_i) begin
      shot_delay_q <= code_delay_q;
      shot_set_q   <= (code_delay_q & set_bit) != '0;
    end
  end

  // Strobe and ID pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_s1_q <= 1'b0;
      strobe_s2_q <= 1'b0;
      strobe_s3_q <= 1'b0;
      id_s1_q     <= '0;
      id_s2_q     <= '0;
      id_s3_q     <= '0;
      set_s2_q    <= 1'b0;
    end else begin
      strobe_s1_q <= shot_strobe_i;
      strobe_s2_q <= strobe_s1_q;
      strobe_s3_q <= strobe_s2_q;
      id_s1_q     <= shot_id_i;
      id_s2_q     <= id_s1_q;
      id_s3_q     <= id_s2_q;
      set_s2_q    <= shot_set_q;
    end
  end

  assign shot_strobe_o  = strobe_s3_q;
  assign shot_id_o      = id_s3_q;
  assign code_delay_o   = code_delay_q;

  assign shot.delay     = shot_delay_q;
  assign shot.strobe_s2 = strobe_s2_q;
  assign shot.set_s2    = set_s2_q;
  assign stat.shot      = strobe_s2_q;

  assign cfg.seq_index  = index_q;
  assign cfg.next_delay = code_delay_q;

endmodule
