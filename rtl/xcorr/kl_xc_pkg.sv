// Shared widths, register map and constants of the coded-shot correlator
package kl_xc_pkg;

  // Geometry
  localparam int XC_LANES = 16;
  localparam int XC_TS_W = 15;
  localparam int XC_ID_W = 8;
  localparam int DELAY_W = 10;
  localparam int DELAY_SHIFT = 3;  // 1 ns delay step in 125 ps timestamp steps
  localparam int CODE_ENTRIES = 256;
  localparam int SPAN_W = 4;
  localparam int SPAN_LOG2_MAX = 10;
  localparam int XC_LATENCY = 3;
  localparam int XC_CNT_W = 16;
  localparam logic [XC_CNT_W-1:0] XC_CNT_MAX = '1;

  // Interference monitor
  localparam int MON_BINS = 192;  // bins of 16 ns up to 2,048 ns plus the largest span
  localparam int MON_BIN_W = 8;
  localparam int MON_CNT_W = 12;
  localparam int MON_ADD_W = $clog2(XC_LANES + 1);  // lanes in one bin at one edge
  localparam int MON_TOTAL_W = 24;
  localparam int MON_WINDOW_W = 8;
  localparam int MON_K_W = 8;
  localparam int MON_K_FRAC = 4;
  localparam int MON_MIN_W = 12;
  localparam int MON_SUM_W = 20;
  localparam int MON_RECIP_W = 20;
  localparam int MON_RECIP_SHIFT = 27;
  localparam int MON_TREE_LEVELS = 8;  // enough for 256 bins
  localparam int MON_LATCH_EDGES = 13;  // strobe sampled at s, latches at s + 13
  localparam int LISTEN_NS = 2048;
  // APB
  localparam int XC_ADDR_W = 12;
  localparam int XC_DATA_W = 32;

  // Register offsets
  localparam logic [XC_ADDR_W-1:0] XC_CTRL = 12'h000;
  localparam logic [XC_ADDR_W-1:0] XC_STATUS = 12'h004;
  localparam logic [XC_ADDR_W-1:0] XC_IRQ_STATUS = 12'h008;
  localparam logic [XC_ADDR_W-1:0] XC_IRQ_ENABLE = 12'h00C;
  localparam logic [XC_ADDR_W-1:0] XC_MON_CFG = 12'h010;
  localparam logic [XC_ADDR_W-1:0] XC_SHOT_COUNT = 12'h014;
  localparam logic [XC_ADDR_W-1:0] XC_MON_COUNT = 12'h018;
  localparam logic [XC_ADDR_W-1:0] XC_MON_PEAK = 12'h020;
  localparam logic [XC_ADDR_W-1:0] XC_MON_MEAN = 12'h024;
  localparam logic [XC_ADDR_W-1:0] XC_MON_TOTAL_A = 12'h028;
  localparam logic [XC_ADDR_W-1:0] XC_MON_TOTAL_B = 12'h02C;
  localparam logic [XC_ADDR_W-1:0] XC_MON_SHOTS = 12'h030;
  localparam logic [XC_ADDR_W-1:0] XC_FWD_BASE = 12'h100;
  localparam logic [XC_ADDR_W-1:0] XC_EARLY_BASE = 12'h140;
  localparam logic [XC_ADDR_W-1:0] XC_TABLE_BASE = 12'h400;

  // CTRL fields
  localparam int CTRL_CODE_EN = 0;
  localparam int CTRL_MON_EN = 1;
  localparam int CTRL_SPAN_LO = 4;
  localparam int CTRL_SEQ_CLEAR = 8;
  localparam int CTRL_STAT_CLEAR = 9;

  // Interrupt bits
  localparam int XC_IRQ_W = 5;
  localparam int IRQ_INTERFERENCE = 0;
  localparam int IRQ_WINDOW = 1;
  localparam int IRQ_SATURATION = 2;
  localparam int IRQ_EARLY = 3;
  localparam int IRQ_UNDECIDED = 4;

  // MON_CFG fields, and its reset: window 64 shots, K 4.0, minimum 96 counts
  localparam int MON_CFG_K_LO = 8;
  localparam int MON_CFG_MIN_LO = 16;
  localparam logic [XC_DATA_W-1:0] MON_CFG_RESET = 32'h0060_4040;
  localparam logic [XC_DATA_W-1:0] MON_CFG_MASK = 32'h0FFF_FFFF;

  // Span field as used: 11 to 15 act as 10
  function automatic logic [SPAN_W-1:0] span_clamp(input logic [SPAN_W-1:0] span);
    return (span > SPAN_W'(SPAN_LOG2_MAX)) ? SPAN_W'(SPAN_LOG2_MAX) : span;
  endfunction

  // Bins that can hold events: 2,048 ns plus the span, in 16 ns bins
  function automatic logic [MON_BIN_W:0] mon_bins_used(input logic [SPAN_W-1:0] span);
    case (span_clamp(
        span
    ))
      4'd5:    return 9'd130;
      4'd6:    return 9'd132;
      4'd7:    return 9'd136;
      4'd8:    return 9'd144;
      4'd9:    return 9'd160;
      4'd10:   return 9'd192;
      default: return 9'd129;
    endcase
  endfunction

  // ceil(2^27 / bins used), exact division of any sum of minima by the bin count
  function automatic logic [MON_RECIP_W-1:0] mon_recip(input logic [SPAN_W-1:0] span);
    case (span_clamp(
        span
    ))
      4'd5:    return 20'd1032445;
      4'd6:    return 20'd1016801;
      4'd7:    return 20'd986896;
      4'd8:    return 20'd932068;
      4'd9:    return 20'd838861;
      4'd10:   return 20'd699051;
      default: return 20'd1040448;
    endcase
  endfunction

endpackage
