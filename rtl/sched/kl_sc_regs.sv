// Register file of the shot scheduler: APB4 slave with no wait states, control pulses, tracker
// settings, the shadowed settings and their active copy, counters, interrupts, and the APB side of
// the segment table. The address and the error and read flags are registered as a transfer starts,
// and read data is selected from that address in the access phase, so a read returns the state
// before the edge that ends it. A segment word is read from the idle bank at the setup edge.
module kl_sc_regs
  import kl_sc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               psel_i,
    input  logic                               penable_i,
    input  logic                               pwrite_i,
    input  logic               [SC_ADDR_W-1:0] paddr_i,
    input  logic               [SC_DATA_W-1:0] pwdata_i,
    input  logic               [          3:0] pstrb_i,
    input  logic               [          2:0] pprot_i,
    output logic               [SC_DATA_W-1:0] prdata_o,
    output logic                               pready_o,
    output logic                               pslverr_o,
           kl_sc_cfg_if.regs                   cfg,
           kl_sc_track_if.user                 track,
           kl_sc_stat_if.regs                  stat,
           kl_sc_table_if.regs                 table_port,
    output logic                               irq_o
);
  localparam int WORD_W = SC_ADDR_W - 2;
  localparam int COUNTERS = 11;
  localparam int COUNT_STROBE = 0;
  localparam int COUNT_FIRED = 1;
  localparam int COUNT_DENIED = 2;
  localparam int COUNT_LATE = 3;
  localparam int COUNT_SPACING = 4;
  localparam int COUNT_MISSED = 5;
  localparam int COUNT_FILL = 6;
  localparam int COUNT_EMIT = 7;
  localparam int COUNT_MISSING = 8;
  localparam int COUNT_UNEXPECTED = 9;
  localparam int COUNT_LOG_OVERFLOW = 10;
  localparam logic [WORD_W-1:0] CREDIT_WORD = SC_REGION_CREDIT_BASE[SC_ADDR_W-1:2];
  localparam logic [1:0] SEG_PAGE = SC_SEG_BASE[SC_ADDR_W-1:SC_ADDR_W-2];
  localparam int SEG_WORD_BIT = 2;
  localparam int SEG_ENTRY_LO = 3;
  localparam int SEG_HALF_W = SEG_W / 2;
  localparam int LOCK_LO = 16;
  localparam int LANDING_LO = 16;
  localparam int STATUS_BANK = 2;
  localparam int STATUS_PENDING = 3;
  localparam int STATUS_ARM = 4;
  localparam int STATUS_COMPLETING = 5;
  localparam int STATUS_LEVEL_LO = 8;
  localparam int STATUS_GOOD_LO = 16;
  localparam int STATUS_ID_LO = 24;
  localparam int LOG_PERIOD_LO = 16;
  localparam int LOG_VALID = 31;

  localparam sched_cfg_t SCHED_RESET = '{
      offset: '0,
      slot_min: SLOT_MIN_RESET,
      frame_shots: FRAME_SHOTS_RESET,
      emit_window: EMIT_WINDOW_RESET,
      landing_window: LANDING_WINDOW_RESET,
      pulse_energy: PULSE_ENERGY_RESET,
      refill_period: REFILL_PERIOD_RESET,
      region_cap: '0,
      region_refill: '0,
      global_cap: '0,
      global_refill: '0,
      landing_lead: LANDING_LEAD_RESET
  };
  localparam track_cfg_t TRACK_RESET = '{
      t_min: T_MIN_RESET,
      t_max: T_MAX_RESET,
      t_jump: T_JUMP_RESET,
      duty_tol: DUTY_TOL_RESET,
      edge_timeout: EDGE_TIMEOUT_RESET,
      blank: BLANK_RESET,
      lock_periods: LOCK_PERIODS_RESET
  };

  // Address decode
  typedef struct packed {
    logic mapped;
    logic writable;
  } access_t;

  function automatic access_t decode(input logic [SC_ADDR_W-1:0] offset);
    logic [WORD_W-1:0] word;
    access_t result;
    word   = offset[SC_ADDR_W-1:2];
    result = '{mapped: 1'b0, writable: 1'b0};
    if (offset[SC_ADDR_W-1:SC_ADDR_W-2] == SEG_PAGE) begin
      result = '{mapped: 1'b1, writable: 1'b1};
    end else if ((word >= CREDIT_WORD) && (word < CREDIT_WORD + WORD_W'(REGIONS))) begin
      result.mapped = 1'b1;
    end else begin
      unique case (offset)
        SC_CTRL, SC_IRQ_STATUS, SC_IRQ_ENABLE, SC_T_MIN, SC_T_MAX, SC_T_JUMP, SC_DUTY_TOL,
        SC_EDGE_TIMEOUT, SC_TRACK, SC_OFFSET, SC_SLOT_MIN, SC_FRAME_SHOTS, SC_WINDOWS,
        SC_PULSE_ENERGY, SC_REFILL_PERIOD, SC_REGION_CAP, SC_REGION_REFILL, SC_GLOBAL_CAP,
        SC_GLOBAL_REFILL, SC_LANDING_LEAD:
        result = '{mapped: 1'b1, writable: 1'b1};
        SC_STATUS, SC_FAULT_CAUSE, SC_PERIOD, SC_HALF, SC_PERIOD_COUNT, SC_STROBE_COUNT,
        SC_FIRED_COUNT, SC_DENIED_COUNT, SC_LATE_COUNT, SC_SPACING_COUNT, SC_MISSED_COUNT,
        SC_FILL_COUNT, SC_EMIT_COUNT, SC_MISSING_COUNT, SC_UNEXPECTED_COUNT,
        SC_LOG_OVERFLOW_COUNT, SC_LOG_GROUP, SC_LOG_PHASE, SC_LOG_COUNTS, SC_GLOBAL_CREDIT:
        result.mapped = 1'b1;
        default: ;
      endcase
    end
    return result;
  endfunction

  function automatic logic [SC_CNT_W-1:0] count_up(input logic [SC_CNT_W-1:0] count,
                                                   input logic add);
    return (add && (count != SC_CNT_MAX)) ? count + 1'b1 : count;
  endfunction

  function automatic logic [SC_DATA_W-1:0] sign_extend(input logic signed [CREDIT_W-1:0] credit);
    return {{(SC_DATA_W - CREDIT_W) {credit[CREDIT_W-1]}}, credit};
  endfunction

  // APB state
  logic                    pready_q;
  logic                    pslverr_q;
  logic                    read_q;
  logic    [   WORD_W-1:0] word_q;
  logic    [SC_ADDR_W-1:0] offset;
  logic    [SC_ADDR_W-1:0] read_offset;
  access_t                 access_now;
  logic                    starting;
  logic                    access_error;
  logic                    write_ok;
  logic                    seg_access;

  // Transfers
  // A transfer starts with its setup phase, or at the first edge out of reset when its access
  // phase was already under way, which then completes one edge later.
  assign starting = psel_i && (!penable_i || !pready_q);
  assign offset = {paddr_i[SC_ADDR_W-1:2], 2'b00};
  assign access_now = decode(offset);
  assign access_error = !access_now.mapped
      || (pwrite_i && (!access_now.writable || (pstrb_i != 4'hF)));
  assign write_ok = psel_i && penable_i && pready_q && pwrite_i && !access_error;
  assign seg_access = paddr_i[SC_ADDR_W-1:SC_ADDR_W-2] == SEG_PAGE;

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
        word_q <= paddr_i[SC_ADDR_W-1:2];
      end
    end
  end

  // Control and settings
  logic                       enable_q;
  logic       [SC_DATA_W-1:0] seg_low_q;
  track_cfg_t                 track_q;
  sched_cfg_t                 shadow_q;
  sched_cfg_t                 active_q;
  logic                       ctrl_write;
  logic                       stat_clear;

  assign ctrl_write = write_ok && (offset == SC_CTRL);
  assign stat_clear = ctrl_write && pwdata_i[CTRL_STAT_CLEAR];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      track_q  <= TRACK_RESET;
      shadow_q <= SCHED_RESET;
    end else if (write_ok) begin
      unique case (offset)
        SC_CTRL:          enable_q <= pwdata_i[CTRL_ENABLE];
        SC_T_MIN:         track_q.t_min <= pwdata_i[PERIOD_W-1:0];
        SC_T_MAX:         track_q.t_max <= pwdata_i[PERIOD_W-1:0];
        SC_T_JUMP:        track_q.t_jump <= pwdata_i[PERIOD_W-1:0];
        SC_DUTY_TOL:      track_q.duty_tol <= pwdata_i[PERIOD_W-1:0];
        SC_EDGE_TIMEOUT:  track_q.edge_timeout <= pwdata_i[PERIOD_W-1:0];
        SC_TRACK: begin
          track_q.blank        <= pwdata_i[BLANK_W-1:0];
          track_q.lock_periods <= pwdata_i[LOCK_LO+:LOCK_W];
        end
        SC_OFFSET:        shadow_q.offset <= pwdata_i[OFFSET_W-1:0];
        SC_SLOT_MIN:      shadow_q.slot_min <= pwdata_i[SLOT_MIN_W-1:0];
        SC_FRAME_SHOTS:   shadow_q.frame_shots <= pwdata_i[SHOTS_W-1:0];
        SC_WINDOWS: begin
          shadow_q.emit_window    <= pwdata_i[WINDOW_W-1:0];
          shadow_q.landing_window <= pwdata_i[LANDING_LO+:WINDOW_W];
        end
        SC_PULSE_ENERGY:  shadow_q.pulse_energy <= pwdata_i[PULSE_W-1:0];
        SC_REFILL_PERIOD: shadow_q.refill_period <= pwdata_i[REFILL_PERIOD_W-1:0];
        SC_REGION_CAP:    shadow_q.region_cap <= pwdata_i[ENERGY_W-1:0];
        SC_REGION_REFILL: shadow_q.region_refill <= pwdata_i[ENERGY_W-1:0];
        SC_GLOBAL_CAP:    shadow_q.global_cap <= pwdata_i[ENERGY_W-1:0];
        SC_GLOBAL_REFILL: shadow_q.global_refill <= pwdata_i[ENERGY_W-1:0];
        SC_LANDING_LEAD:  shadow_q.landing_lead <= pwdata_i[WINDOW_W-1:0];
        default:          ;
      endcase
    end
  end

  // Active copy, loaded from the shadow as it stands before the edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= SCHED_RESET;
    end else if (cfg.load) begin
      active_q <= shadow_q;
    end
  end

  assign cfg.enable_q = enable_q;
  assign cfg.enable_d = ctrl_write ? pwdata_i[CTRL_ENABLE] : enable_q;
  assign cfg.fault_clear = ctrl_write && pwdata_i[CTRL_FAULT_CLEAR];
  assign cfg.swap = ctrl_write && pwdata_i[CTRL_SWAP];
  assign cfg.stat_clear = stat_clear;
  assign cfg.log_pop = ctrl_write && pwdata_i[CTRL_LOG_POP];
  assign cfg.track = track_q;
  assign cfg.active = active_q;
  assign cfg.shadow = shadow_q;

  // Segment table
  // The RAM has no write mask: the low word waits here and goes in with the high word.
  logic seg_write;
  logic seg_high;

  assign seg_high  = paddr_i[SEG_WORD_BIT];
  assign seg_write = write_ok && seg_access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_low_q <= '0;
    end else if (seg_write && !seg_high) begin
      seg_low_q <= pwdata_i;
    end
  end

  assign table_port.read  = starting && !pwrite_i && seg_access && !access_error;
  assign table_port.write = seg_write && seg_high;
  assign table_port.addr  = paddr_i[SEG_ENTRY_LO+:SEG_ADDR_W];
  assign table_port.wdata = {(SEG_HALF_W - PHASE_W)'(0), pwdata_i[PHASE_W-1:0], seg_low_q};

  // Counters
  logic [COUNTERS-1:0]               count_add;
  logic [COUNTERS-1:0][SC_CNT_W-1:0] count_q;
  logic                              count_reach;

  always_comb begin
    count_add                     = '0;
    count_add[COUNT_STROBE]       = stat.strobe;
    count_add[COUNT_FIRED]        = stat.fired;
    count_add[COUNT_DENIED]       = stat.denied;
    count_add[COUNT_LATE]         = stat.late;
    count_add[COUNT_SPACING]      = stat.spacing;
    count_add[COUNT_MISSED]       = stat.missed;
    count_add[COUNT_FILL]         = stat.fill;
    count_add[COUNT_EMIT]         = stat.emission;
    count_add[COUNT_MISSING]      = stat.missing;
    count_add[COUNT_UNEXPECTED]   = stat.unexpected;
    count_add[COUNT_LOG_OVERFLOW] = stat.log_overflow;
  end

  always_comb begin
    count_reach = 1'b0;
    for (int index = 0; index < COUNTERS; index++) begin
      count_reach |= count_add[index] && (count_q[index] == SC_CNT_MAX - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stat_clear) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        count_q[index] <= count_up(count_q[index], count_add[index]);
      end
    end
  end

  // Interrupts: a set beats a write-one-to-clear at the same edge
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic             irq_q;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_FAULT]        = track.fault_enter;
    irq_set[IRQ_LOCK]         = track.lock_enter;
    irq_set[IRQ_MISSING]      = stat.missing;
    irq_set[IRQ_UNEXPECTED]   = stat.unexpected;
    irq_set[IRQ_DENIED]       = stat.denied;
    irq_set[IRQ_SKIP]         = stat.late || stat.spacing;
    irq_set[IRQ_LOG]          = stat.log_push;
    irq_set[IRQ_LOG_OVERFLOW] = stat.log_overflow;
    irq_set[IRQ_SATURATION]   = count_reach && !stat_clear;
  end

  assign irq_clear = (write_ok && (offset == SC_IRQ_STATUS)) ? pwdata_i[IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = (write_ok && (offset == SC_IRQ_ENABLE)) ? pwdata_i[IRQ_W-1:0]
      : irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= (irq_status_d & irq_enable_d) != '0;
    end
  end

  // Read data
  logic                  log_valid;
  logic [ SC_DATA_W-1:0] read_value;
  logic [SEG_HALF_W-1:0] seg_word;

  assign read_offset = {word_q, 2'b00};
  assign log_valid = stat.log_level != '0;
  assign seg_word = word_q[0] ? SEG_HALF_W'(table_port.rdata[SEG_HALF_W+:PHASE_W])
      : table_port.rdata[SEG_HALF_W-1:0];

  always_comb begin
    read_value = '0;
    if (read_offset[SC_ADDR_W-1:SC_ADDR_W-2] == SEG_PAGE) begin
      read_value = seg_word;
    end else if ((word_q >= CREDIT_WORD) && (word_q < CREDIT_WORD + WORD_W'(REGIONS))) begin
      read_value = sign_extend(stat.region_credit[word_q[REGION_W-1:0]]);
    end else begin
      unique case (read_offset)
        SC_CTRL:               read_value[CTRL_ENABLE] = enable_q;
        SC_STATUS: begin
          read_value[1:0]                          = track.state_q;
          read_value[STATUS_BANK]                  = stat.active_bank;
          read_value[STATUS_PENDING]               = stat.swap_pending;
          read_value[STATUS_ARM]                   = track.arm_q;
          read_value[STATUS_COMPLETING]            = stat.completing;
          read_value[STATUS_LEVEL_LO+:LOG_LEVEL_W] = stat.log_level;
          read_value[STATUS_GOOD_LO+:LOCK_W]       = track.good_count_q;
          read_value[STATUS_ID_LO+:ID_W]           = stat.next_id;
        end
        SC_IRQ_STATUS:         read_value = SC_DATA_W'(irq_status_q);
        SC_IRQ_ENABLE:         read_value = SC_DATA_W'(irq_enable_q);
        SC_FAULT_CAUSE:        read_value = SC_DATA_W'(track.cause_q);
        SC_PERIOD:             read_value = SC_DATA_W'(track.period_q);
        SC_HALF:               read_value = SC_DATA_W'(track.half_q);
        SC_PERIOD_COUNT:       read_value = SC_DATA_W'(track.period_count_q);
        SC_T_MIN:              read_value = SC_DATA_W'(track_q.t_min);
        SC_T_MAX:              read_value = SC_DATA_W'(track_q.t_max);
        SC_T_JUMP:             read_value = SC_DATA_W'(track_q.t_jump);
        SC_DUTY_TOL:           read_value = SC_DATA_W'(track_q.duty_tol);
        SC_EDGE_TIMEOUT:       read_value = SC_DATA_W'(track_q.edge_timeout);
        SC_TRACK: begin
          read_value[BLANK_W-1:0]     = track_q.blank;
          read_value[LOCK_LO+:LOCK_W] = track_q.lock_periods;
        end
        SC_OFFSET:             read_value[OFFSET_W-1:0] = shadow_q.offset;
        SC_SLOT_MIN:           read_value = SC_DATA_W'(shadow_q.slot_min);
        SC_FRAME_SHOTS:        read_value = SC_DATA_W'(shadow_q.frame_shots);
        SC_WINDOWS: begin
          read_value[WINDOW_W-1:0]         = shadow_q.emit_window;
          read_value[LANDING_LO+:WINDOW_W] = shadow_q.landing_window;
        end
        SC_PULSE_ENERGY:       read_value = SC_DATA_W'(shadow_q.pulse_energy);
        SC_REFILL_PERIOD:      read_value = SC_DATA_W'(shadow_q.refill_period);
        SC_REGION_CAP:         read_value = SC_DATA_W'(shadow_q.region_cap);
        SC_REGION_REFILL:      read_value = SC_DATA_W'(shadow_q.region_refill);
        SC_GLOBAL_CAP:         read_value = SC_DATA_W'(shadow_q.global_cap);
        SC_GLOBAL_REFILL:      read_value = SC_DATA_W'(shadow_q.global_refill);
        SC_LANDING_LEAD:       read_value = SC_DATA_W'(shadow_q.landing_lead);
        SC_STROBE_COUNT:       read_value = SC_DATA_W'(count_q[COUNT_STROBE]);
        SC_FIRED_COUNT:        read_value = SC_DATA_W'(count_q[COUNT_FIRED]);
        SC_DENIED_COUNT:       read_value = SC_DATA_W'(count_q[COUNT_DENIED]);
        SC_LATE_COUNT:         read_value = SC_DATA_W'(count_q[COUNT_LATE]);
        SC_SPACING_COUNT:      read_value = SC_DATA_W'(count_q[COUNT_SPACING]);
        SC_MISSED_COUNT:       read_value = SC_DATA_W'(count_q[COUNT_MISSED]);
        SC_FILL_COUNT:         read_value = SC_DATA_W'(count_q[COUNT_FILL]);
        SC_EMIT_COUNT:         read_value = SC_DATA_W'(count_q[COUNT_EMIT]);
        SC_MISSING_COUNT:      read_value = SC_DATA_W'(count_q[COUNT_MISSING]);
        SC_UNEXPECTED_COUNT:   read_value = SC_DATA_W'(count_q[COUNT_UNEXPECTED]);
        SC_LOG_OVERFLOW_COUNT: read_value = SC_DATA_W'(count_q[COUNT_LOG_OVERFLOW]);
        SC_LOG_GROUP: begin
          if (log_valid) begin
            read_value[GROUP_W-1:0]            = stat.log_head.group;
            read_value[LOG_PERIOD_LO+:GROUP_W] = stat.log_head.period_count;
          end
        end
        SC_LOG_PHASE: begin
          if (log_valid) begin
            read_value[PHASE_W-1:0] = stat.log_head.first_phase;
          end
          read_value[LOG_VALID] = log_valid;
        end
        SC_LOG_COUNTS: begin
          if (log_valid) begin
            read_value = {
              stat.log_head.group_end,
              stat.log_head.filled,
              stat.log_head.denied,
              stat.log_head.fired
            };
          end
        end
        SC_GLOBAL_CREDIT:      read_value = sign_extend(stat.global_credit);
        default:               ;
      endcase
    end
  end

  // Outputs
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = read_q ? read_value : '0;
  assign irq_o = irq_q;

  // Reserved bits of a segment's high word are not returned, since an unwritten entry holds anything
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0], table_port.rdata[SEG_W-1:SEG_HALF_W+PHASE_W]};

endmodule
