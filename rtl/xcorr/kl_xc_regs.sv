// Register file of the correlator: APB4 slave with no wait states, control, code table port,
// statistics and interrupts. The address and the error and read flags are registered as a transfer
// starts, and the read data is selected from the current registers during the access phase, so a
// read returns the state before the edge that ends it. Writes take effect at that edge.
module kl_xc_regs #(
    parameter int LANES        = 16,
    parameter int CODE_ENTRIES = 256
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic              [11:0] paddr_i,
    input  logic              [31:0] pwdata_i,
    input  logic              [ 3:0] pstrb_i,
    input  logic              [ 2:0] pprot_i,
    output logic              [31:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o,
           kl_xc_cfg_if.regs         cfg,
           kl_xc_stat_if.regs        stat,
           kl_xc_mon_if.regs         mon
);
  import kl_xc_pkg::*;

  localparam int INDEX_W = $clog2(CODE_ENTRIES);
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int WORD_W = XC_ADDR_W - 2;
  localparam int TABLE_SLOTS = 256;
  localparam int COUNT_SLOTS = 16;
  localparam logic [WORD_W-1:0] TABLE_WORD = XC_TABLE_BASE[XC_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] FWD_WORD = XC_FWD_BASE[XC_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] EARLY_WORD = XC_EARLY_BASE[XC_ADDR_W-1:2];
  localparam int STATUS_DELAY_LO = 8;
  localparam int STATUS_WINDOW_OPEN = 20;
  localparam int STATUS_FLAG = 21;
  localparam int STATUS_UNDECIDED = 22;
  localparam int HIGH_HALF_LO = 16;

  // Word address and decode
  typedef struct packed {
    logic mapped;
    logic writable;
  } access_t;

  function automatic access_t decode(input logic [XC_ADDR_W-1:0] offset);
    logic [WORD_W-1:0] word;
    access_t result;
    word   = offset[XC_ADDR_W-1:2];
    result = '{mapped: 1'b0, writable: 1'b0};
    if ((word >= TABLE_WORD) && (word < TABLE_WORD + WORD_W'(TABLE_SLOTS))) begin
      result.mapped   = (word - TABLE_WORD) < WORD_W'(CODE_ENTRIES);
      result.writable = 1'b1;
    end else if ((word >= FWD_WORD) && (word < FWD_WORD + WORD_W'(COUNT_SLOTS))) begin
      result.mapped = (word - FWD_WORD) < WORD_W'(LANES);
    end else if ((word >= EARLY_WORD) && (word < EARLY_WORD + WORD_W'(COUNT_SLOTS))) begin
      result.mapped = (word - EARLY_WORD) < WORD_W'(LANES);
    end else begin
      unique case (offset)
        XC_CTRL, XC_IRQ_STATUS, XC_IRQ_ENABLE, XC_MON_CFG:
        result = '{mapped: 1'b1, writable: 1'b1};
        XC_STATUS, XC_SHOT_COUNT, XC_MON_COUNT, XC_MON_PEAK, XC_MON_MEAN, XC_MON_TOTAL_A,
        XC_MON_TOTAL_B, XC_MON_SHOTS:
        result.mapped = 1'b1;
        default: ;
      endcase
    end
    return result;
  endfunction

  function automatic logic [XC_CNT_W-1:0] count_up(input logic [XC_CNT_W-1:0] count,
                                                   input logic add);
    return (add && (count != XC_CNT_MAX)) ? count + 1'b1 : count;
  endfunction

  // APB state
  logic                                  pready_q;
  logic                                  pslverr_q;
  logic                                  read_q;
  logic    [   WORD_W-1:0]               word_q;
  logic    [XC_ADDR_W-1:0]               offset;
  logic    [XC_ADDR_W-1:0]               read_offset;
  access_t                               access_now;
  logic                                  starting;
  logic                                  access_error;
  logic                                  write_ok;

  // Register state
  logic                                  code_en_q;
  logic                                  mon_en_q;
  logic    [   SPAN_W-1:0]               span_q;
  logic    [XC_DATA_W-1:0]               mon_cfg_q;
  logic    [ XC_IRQ_W-1:0]               irq_status_q;
  logic    [ XC_IRQ_W-1:0]               irq_enable_q;
  logic                                  irq_q;
  logic    [    LANES-1:0][XC_CNT_W-1:0] fwd_count_q;
  logic    [    LANES-1:0][XC_CNT_W-1:0] early_count_q;
  logic    [ XC_CNT_W-1:0]               shot_count_q;
  logic    [ XC_CNT_W-1:0]               window_count_q;
  logic    [ XC_CNT_W-1:0]               flagged_count_q;

  // Transfers
  // A transfer starts with its setup phase, or at the first edge out of reset when its access
  // phase was already under way, which then completes one edge later.
  assign starting = psel_i && (!penable_i || !pready_q);
  assign offset = {paddr_i[XC_ADDR_W-1:2], 2'b00};
  assign access_now = decode(offset);
  assign access_error = !access_now.mapped
      || (pwrite_i && (!access_now.writable || (pstrb_i != 4'hF)));
  assign write_ok = psel_i && penable_i && pready_q && pwrite_i && !access_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      read_q    <= 1'b0;
      word_q    <= '0;
    end else begin
      pready_q  <= 1'b1;
      pslverr_q <= starting && access_error;
      read_q    <= starting && !pwrite_i && !access_error;
      if (starting) begin
        word_q <= paddr_i[XC_ADDR_W-1:2];
      end
    end
  end

  // Writes
  logic ctrl_write;
  logic seq_clear;
  logic stat_clear;
  logic table_write;

  assign ctrl_write  = write_ok && (offset == XC_CTRL);
  assign seq_clear   = ctrl_write && pwdata_i[CTRL_SEQ_CLEAR];
  assign stat_clear  = ctrl_write && pwdata_i[CTRL_STAT_CLEAR];
  assign table_write = write_ok && (paddr_i[XC_ADDR_W-1:XC_ADDR_W-2] == 2'b01);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_en_q    <= 1'b0;
      mon_en_q     <= 1'b0;
      span_q       <= '0;
      mon_cfg_q    <= MON_CFG_RESET;
      irq_enable_q <= '0;
    end else if (write_ok) begin
      unique case (offset)
        XC_CTRL: begin
          code_en_q <= pwdata_i[CTRL_CODE_EN];
          mon_en_q  <= pwdata_i[CTRL_MON_EN];
          span_q    <= pwdata_i[CTRL_SPAN_LO+:SPAN_W];
        end
        XC_MON_CFG:    mon_cfg_q <= pwdata_i & MON_CFG_MASK;
        XC_IRQ_ENABLE: irq_enable_q <= pwdata_i[XC_IRQ_W-1:0];
        default:       ;
      endcase
    end
  end

  // Control to the sequencer and the monitor
  assign cfg.code_en_q = code_en_q;
  assign cfg.code_en_d = ctrl_write ? pwdata_i[CTRL_CODE_EN] : code_en_q;
  assign cfg.span_q = span_q;
  assign cfg.span_d = ctrl_write ? pwdata_i[CTRL_SPAN_LO+:SPAN_W] : span_q;
  assign cfg.mon_en_q = mon_en_q;
  assign cfg.seq_clear = seq_clear;
  assign cfg.table_we = table_write;
  assign cfg.table_waddr = INDEX_W'(paddr_i[XC_ADDR_W-1:2]);
  assign cfg.table_wdata = pwdata_i[DELAY_W-1:0];
  assign cfg.table_raddr = INDEX_W'(word_q);
  assign cfg.mon_window = mon_cfg_q[MON_WINDOW_W-1:0];
  assign cfg.mon_k = mon_cfg_q[MON_CFG_K_LO+:MON_K_W];
  assign cfg.mon_min = mon_cfg_q[MON_CFG_MIN_LO+:MON_MIN_W];

  // Statistics
  logic [LANES-1:0] fwd_reach;
  logic [LANES-1:0] early_reach;
  logic             shot_reach;
  logic             window_reach;
  logic             flagged_reach;
  logic             counter_reach;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fwd_reach[lane]   = stat.fwd[lane] && (fwd_count_q[lane] == XC_CNT_MAX - 1'b1);
      early_reach[lane] = stat.early[lane] && (early_count_q[lane] == XC_CNT_MAX - 1'b1);
    end
  end

  assign shot_reach = stat.shot && (shot_count_q == XC_CNT_MAX - 1'b1);
  assign window_reach = mon.window_done && (window_count_q == XC_CNT_MAX - 1'b1);
  assign flagged_reach = mon.flag_now && (flagged_count_q == XC_CNT_MAX - 1'b1);
  assign counter_reach = (fwd_reach != '0) || (early_reach != '0) || shot_reach || window_reach
      || flagged_reach;

  always_ff @(posedge clk) begin
    if (!rst_n || stat_clear) begin
      fwd_count_q     <= '0;
      early_count_q   <= '0;
      shot_count_q    <= '0;
      window_count_q  <= '0;
      flagged_count_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        fwd_count_q[lane]   <= count_up(fwd_count_q[lane], stat.fwd[lane]);
        early_count_q[lane] <= count_up(early_count_q[lane], stat.early[lane]);
      end
      shot_count_q    <= count_up(shot_count_q, stat.shot);
      window_count_q  <= count_up(window_count_q, mon.window_done);
      flagged_count_q <= count_up(flagged_count_q, mon.flag_now);
    end
  end

  // Interrupts: a set beats a write-one-to-clear at the same edge
  logic [XC_IRQ_W-1:0] irq_set;
  logic [XC_IRQ_W-1:0] irq_clear;
  logic [XC_IRQ_W-1:0] irq_status_d;
  logic [XC_IRQ_W-1:0] irq_enable_d;
  logic                irq_enable_write;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_INTERFERENCE] = mon.flag_now;
    irq_set[IRQ_WINDOW]       = mon.window_done;
    irq_set[IRQ_SATURATION]   = counter_reach && !stat_clear;
    irq_set[IRQ_EARLY]        = stat.early != '0;
    irq_set[IRQ_UNDECIDED]    = mon.undecided_now;
  end

  assign irq_clear = (write_ok && (offset == XC_IRQ_STATUS)) ? pwdata_i[XC_IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_write = write_ok && (offset == XC_IRQ_ENABLE);
  assign irq_enable_d = irq_enable_write ? pwdata_i[XC_IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= (irq_status_d & irq_enable_d) != '0;
    end
  end

  // Read data
  logic [   LANE_W-1:0] read_lane;
  logic [XC_DATA_W-1:0] read_value;

  assign read_offset = {word_q, 2'b00};
  assign read_lane   = LANE_W'(word_q);

  always_comb begin
    read_value = '0;
    if ((word_q >= TABLE_WORD) && (word_q < TABLE_WORD + WORD_W'(TABLE_SLOTS))) begin
      read_value = XC_DATA_W'(cfg.table_rdata);
    end else if ((word_q >= FWD_WORD) && (word_q < FWD_WORD + WORD_W'(COUNT_SLOTS))) begin
      read_value = XC_DATA_W'(fwd_count_q[read_lane]);
    end else if ((word_q >= EARLY_WORD) && (word_q < EARLY_WORD + WORD_W'(COUNT_SLOTS))) begin
      read_value = XC_DATA_W'(early_count_q[read_lane]);
    end else begin
      unique case (read_offset)
        XC_CTRL: begin
          read_value[CTRL_CODE_EN]         = code_en_q;
          read_value[CTRL_MON_EN]          = mon_en_q;
          read_value[CTRL_SPAN_LO+:SPAN_W] = span_q;
        end
        XC_STATUS: begin
          read_value[INDEX_W-1:0]              = cfg.seq_index;
          read_value[STATUS_DELAY_LO+:DELAY_W] = cfg.next_delay;
          read_value[STATUS_WINDOW_OPEN]       = mon.window_open;
          read_value[STATUS_FLAG]              = mon.flag;
          read_value[STATUS_UNDECIDED]         = mon.undecided;
        end
        XC_IRQ_STATUS:  read_value = XC_DATA_W'(irq_status_q);
        XC_IRQ_ENABLE:  read_value = XC_DATA_W'(irq_enable_q);
        XC_MON_CFG:     read_value = mon_cfg_q;
        XC_SHOT_COUNT:  read_value = XC_DATA_W'(shot_count_q);
        XC_MON_COUNT:   read_value = {flagged_count_q, window_count_q};
        XC_MON_PEAK: begin
          read_value[MON_CNT_W-1:0]           = mon.peak;
          read_value[HIGH_HALF_LO+:MON_BIN_W] = mon.peak_bin;
        end
        XC_MON_MEAN: begin
          read_value[MON_CNT_W-1:0]           = mon.mean;
          read_value[HIGH_HALF_LO+:MON_CNT_W] = mon.excess;
        end
        XC_MON_TOTAL_A: read_value = XC_DATA_W'(mon.total_a);
        XC_MON_TOTAL_B: read_value = XC_DATA_W'(mon.total_b);
        XC_MON_SHOTS: begin
          read_value[MON_WINDOW_W-1:0]           = mon.shots_a;
          read_value[HIGH_HALF_LO+:MON_WINDOW_W] = mon.shots_b;
        end
        default:        ;
      endcase
    end
  end

  // Outputs
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = read_q ? read_value : '0;
  assign irq_o = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

endmodule
