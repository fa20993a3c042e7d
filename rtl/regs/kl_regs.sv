// Register file: APB4 slave with shadow parameters, statistics and interrupts.
// The slave answers with no wait state. Read data and the error flag are registered at the edge
// that starts a transfer, and a write takes effect at the edge that ends its access phase.
// Statistics saturate at 4,095 and a clear beats an increment in the same cycle.
module kl_regs
  import kl_pkg::*;
#(
    parameter int PILEUP_EN   = 1,
    parameter int WEATHER_EN  = 1,
    parameter int SNAPSHOT_EN = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic           [11:0] paddr,
    input  logic           [31:0] pwdata,
    input  logic           [ 3:0] pstrb,
    input  logic           [ 2:0] pprot,
    output logic           [31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
           kl_ctrl_if.regs        ctrl,
           kl_stat_if.regs        stat,
    output logic                  irq
);
  localparam int DATA_W = 32;
  localparam int DROP_SPAN = LANES * REG_DROP_LANE_STRIDE;
  localparam int REASON_W = 3;
  localparam int SPAD_MAX = 16;
  localparam int FOG_K_MAX = 16;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {
    4'd0, 12'(BINS), 3'd0, 5'(LANES), 5'd0, SNAPSHOT_EN != 0, WEATHER_EN != 0, PILEUP_EN != 0
  };

  // Register select
  logic [11:0] reg_addr;
  logic drop_hit;
  logic [LANE_W-1:0] drop_lane;
  logic [REASON_W-1:0] drop_reason;
  logic [11:0] drop_offset;

  assign reg_addr = {paddr[11:2], 2'b00};
  assign drop_offset = reg_addr - REG_DROP_BASE;
  assign drop_lane = drop_offset[5+:LANE_W];
  assign drop_reason = drop_offset[2+:REASON_W];
  assign drop_hit = (reg_addr >= REG_DROP_BASE) && (reg_addr < REG_DROP_BASE + 12'(DROP_SPAN))
      && (drop_offset[4:2] < REASON_W'(DROP_REASONS));

  // Register state
  logic enable_q;
  kl_param_t shadow_q;
  logic [IRQS-1:0] irq_status_q;
  logic [IRQS-1:0] irq_enable_q;
  logic [FRAME_W-1:0] last_frame_q;
  logic [STAT_W-1:0] frame_count_q;
  logic [STAT_W-1:0] overrun_count_q;
  logic [STAT_W-1:0] missing_count_q;
  logic [STAT_W-1:0] dup_count_q;
  logic [STAT_W-1:0] id_error_count_q;
  logic [STAT_W-1:0] fog_count_q;
  logic [STAT_W-1:0] rain_count_q;
  logic [LANES-1:0][DROP_REASONS-1:0][STAT_W-1:0] drop_count_q;

  // Drop counter of the addressed lane and reason
  logic [STAT_W-1:0] drop_value;

  always_comb begin
    drop_value = '0;
    for (int reason = 0; reason < DROP_REASONS; reason++) begin
      if (drop_reason == REASON_W'(reason)) begin
        drop_value = drop_count_q[drop_lane][reason];
      end
    end
  end

  // Decode
  logic mapped;
  logic writable;
  logic legal;
  logic [DATA_W-1:0] read_value;

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    legal      = 1'b1;
    read_value = '0;
    unique case (reg_addr)
      REG_CTRL: begin
        writable   = 1'b1;
        read_value = {31'd0, enable_q};
      end
      REG_STATUS: begin
        read_value = {
          24'd0, ctrl.tokens[3:0], 1'b0, ctrl.processing, ctrl.frame_open, ctrl.init_done
        };
      end
      REG_BUILD: read_value = BUILD_VALUE;
      REG_IRQ_STATUS: begin
        writable   = 1'b1;
        read_value = DATA_W'(irq_status_q);
      end
      REG_IRQ_ENABLE: begin
        writable   = 1'b1;
        read_value = DATA_W'(irq_enable_q);
      end
      REG_FRAME_COUNT: read_value = DATA_W'(frame_count_q);
      REG_OVERRUN_COUNT: read_value = DATA_W'(overrun_count_q);
      REG_MISSING_COUNT: read_value = DATA_W'(missing_count_q);
      REG_DUP_COUNT: read_value = DATA_W'(dup_count_q);
      REG_ID_ERROR_COUNT: read_value = DATA_W'(id_error_count_q);
      REG_FOG_COUNT: read_value = DATA_W'(fog_count_q);
      REG_RAIN_COUNT: read_value = DATA_W'(rain_count_q);
      REG_LAST_FRAME: read_value = DATA_W'(last_frame_q);
      REG_FRAME_CFG: begin
        writable   = 1'b1;
        legal      = (pwdata[8:0] >= 9'd1) && (pwdata[8:0] <= 9'(SPF_MAX));
        read_value = {shadow_q.listen_timeout, 7'd0, shadow_q.shots_per_frame};
      end
      REG_WINDOW: begin
        writable   = 1'b1;
        read_value = {5'd0, shadow_q.range_limit, 5'd0, shadow_q.blank_end};
      end
      REG_HOT_CFG: begin
        writable   = 1'b1;
        read_value = {16'd0, shadow_q.hot_limit};
      end
      REG_SHOT_CFG: begin
        writable   = 1'b1;
        legal      = (pwdata[20:16] >= 5'd1) && (pwdata[20:16] <= 5'(SPAD_MAX));
        read_value = {11'd0, shadow_q.spad_count, 8'd0, shadow_q.skip_max};
      end
      REG_PILEUP_CFG: begin
        writable   = 1'b1;
        read_value = {16'd0, shadow_q.pileup_dmin};
      end
      REG_TAPS: begin
        writable   = 1'b1;
        read_value = shadow_q.taps;
      end
      REG_FILTER: begin
        writable = 1'b1;
        read_value = {
          shadow_q.keep_k, shadow_q.prom_k, shadow_q.thr_k, 4'd0, shadow_q.filter_shift
        };
      end
      REG_MIN_HEIGHT: begin
        writable   = 1'b1;
        read_value = DATA_W'(shadow_q.min_height);
      end
      REG_NOISE_MIN: begin
        writable   = 1'b1;
        read_value = DATA_W'(shadow_q.noise_min);
      end
      REG_CLASS_CFG: begin
        writable = 1'b1;
        read_value = {
          shadow_q.soft_ratio,
          shadow_q.hard_ratio,
          2'd0,
          shadow_q.soft_width,
          2'd0,
          shadow_q.hard_width
        };
      end
      REG_WEATHER_CFG: begin
        writable   = 1'b1;
        legal      = (pwdata[20:16] >= 5'd1) && (pwdata[20:16] <= 5'(FOG_K_MAX));
        read_value = {11'd0, shadow_q.fog_k, 5'd0, shadow_q.near_bin};
      end
      REG_RANGE_CFG: begin
        writable   = 1'b1;
        read_value = {shadow_q.range_offset, shadow_q.range_scale};
      end
      REG_SNAP_CFG: begin
        writable   = 1'b1;
        read_value = {23'd0, shadow_q.snap_enable, 4'd0, shadow_q.snap_pixel};
      end
      REG_DETECT_CFG: begin
        writable   = 1'b1;
        legal      = (pwdata[5:0] >= 6'd1) && (pwdata[5:0] <= 6'(WINDOW_HALF));
        read_value = {26'd0, shadow_q.base_half};
      end
      default: begin
        mapped     = drop_hit;
        read_value = drop_hit ? DATA_W'(drop_value) : '0;
      end
    endcase
  end

  // Access
  // A transfer starts with its setup phase, or at the first edge out of reset when its access
  // phase was already under way, which then completes one edge later.
  logic starting;
  logic access_error;
  logic write_ok;

  assign starting = psel && (!penable || !pready);
  assign access_error = !mapped || (pwrite && ((pstrb != 4'hF) || !writable || !legal));
  assign write_ok = psel && penable && pready && pwrite && !access_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= 1'b1;
      pslverr <= starting && access_error;
      prdata  <= (starting && !pwrite && !access_error) ? read_value : '0;
    end
  end

  // Control and parameters
  logic stat_clear;

  assign stat_clear = write_ok && (reg_addr == REG_CTRL) && pwdata[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      irq_enable_q <= '0;
      shadow_q     <= PARAM_RESET;
    end else if (write_ok) begin
      unique case (reg_addr)
        REG_CTRL:       enable_q <= pwdata[0];
        REG_IRQ_ENABLE: irq_enable_q <= pwdata[IRQS-1:0];
        REG_FRAME_CFG: begin
          shadow_q.shots_per_frame <= pwdata[8:0];
          shadow_q.listen_timeout  <= pwdata[31:16];
        end
        REG_WINDOW: begin
          shadow_q.blank_end   <= pwdata[10:0];
          shadow_q.range_limit <= pwdata[26:16];
        end
        REG_HOT_CFG:    shadow_q.hot_limit <= pwdata[15:0];
        REG_SHOT_CFG: begin
          shadow_q.skip_max   <= pwdata[7:0];
          shadow_q.spad_count <= pwdata[20:16];
        end
        REG_PILEUP_CFG: shadow_q.pileup_dmin <= pwdata[15:0];
        REG_TAPS:       shadow_q.taps <= pwdata;
        REG_FILTER: begin
          shadow_q.filter_shift <= pwdata[3:0];
          shadow_q.thr_k        <= pwdata[15:8];
          shadow_q.prom_k       <= pwdata[23:16];
          shadow_q.keep_k       <= pwdata[31:24];
        end
        REG_MIN_HEIGHT: shadow_q.min_height <= pwdata[FLOOR_W-1:0];
        REG_NOISE_MIN:  shadow_q.noise_min <= pwdata[FLOOR_W-1:0];
        REG_CLASS_CFG: begin
          shadow_q.hard_width <= pwdata[5:0];
          shadow_q.soft_width <= pwdata[13:8];
          shadow_q.hard_ratio <= pwdata[23:16];
          shadow_q.soft_ratio <= pwdata[31:24];
        end
        REG_WEATHER_CFG: begin
          shadow_q.near_bin <= pwdata[10:0];
          shadow_q.fog_k    <= pwdata[20:16];
        end
        REG_RANGE_CFG: begin
          shadow_q.range_scale  <= pwdata[15:0];
          shadow_q.range_offset <= pwdata[31:16];
        end
        REG_SNAP_CFG: begin
          if (SNAPSHOT_EN != 0) begin
            shadow_q.snap_pixel  <= pwdata[3:0];
            shadow_q.snap_enable <= pwdata[8];
          end
        end
        REG_DETECT_CFG: shadow_q.base_half <= pwdata[5:0];
        default:        ;
      endcase
    end
  end

  assign ctrl.enable = enable_q;
  assign ctrl.shadow = shadow_q;

  // Statistics
  function automatic logic [STAT_W-1:0] saturate_add(logic [STAT_W-1:0] count,
                                                     logic [SHOT_ID_W-1:0] amount);
    logic [STAT_W:0] sum;
    sum = {1'b0, count} + (STAT_W + 1)'(amount);
    return sum[STAT_W] ? STAT_MAX : sum[STAT_W-1:0];
  endfunction

  logic [LANES-1:0][DROP_REASONS-1:0] drop_event;
  logic [LANES-1:0][DROP_REASONS-1:0] drop_reach;
  logic frame_reach;
  logic overrun_reach;
  logic missing_reach;
  logic dup_reach;
  logic id_error_reach;
  logic fog_reach;
  logic rain_reach;
  logic fog_event;
  logic rain_event;

  assign fog_event  = (WEATHER_EN != 0) && stat.fog_suppressed;
  assign rain_event = (WEATHER_EN != 0) && stat.rain_suppressed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int reason = 0; reason < DROP_REASONS; reason++) begin
        drop_event[lane][reason] = stat.drop_valid[lane]
            && (stat.drop_reason[lane] == kl_drop_e'(reason));
        drop_reach[lane][reason] = drop_event[lane][reason]
            && (drop_count_q[lane][reason] == STAT_MAX - 1'b1);
      end
    end
  end

  assign frame_reach = stat.frame_opened && (frame_count_q == STAT_MAX - 1'b1);
  assign overrun_reach = stat.frame_dropped && (overrun_count_q == STAT_MAX - 1'b1);
  assign missing_reach = (missing_count_q != STAT_MAX) && (saturate_add(
      missing_count_q, stat.missing_add
  ) == STAT_MAX);
  assign dup_reach = stat.dup_shot && (dup_count_q == STAT_MAX - 1'b1);
  assign id_error_reach = stat.id_error && (id_error_count_q == STAT_MAX - 1'b1);
  assign fog_reach = fog_event && (fog_count_q == STAT_MAX - 1'b1);
  assign rain_reach = rain_event && (rain_count_q == STAT_MAX - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || stat_clear) begin
      frame_count_q    <= '0;
      overrun_count_q  <= '0;
      missing_count_q  <= '0;
      dup_count_q      <= '0;
      id_error_count_q <= '0;
      fog_count_q      <= '0;
      rain_count_q     <= '0;
      drop_count_q     <= '0;
    end else begin
      frame_count_q    <= saturate_add(frame_count_q, SHOT_ID_W'(stat.frame_opened));
      overrun_count_q  <= saturate_add(overrun_count_q, SHOT_ID_W'(stat.frame_dropped));
      missing_count_q  <= saturate_add(missing_count_q, stat.missing_add);
      dup_count_q      <= saturate_add(dup_count_q, SHOT_ID_W'(stat.dup_shot));
      id_error_count_q <= saturate_add(id_error_count_q, SHOT_ID_W'(stat.id_error));
      fog_count_q      <= saturate_add(fog_count_q, SHOT_ID_W'(fog_event));
      rain_count_q     <= saturate_add(rain_count_q, SHOT_ID_W'(rain_event));
      for (int lane = 0; lane < LANES; lane++) begin
        for (int reason = 0; reason < DROP_REASONS; reason++) begin
          drop_count_q[lane][reason] <=
              saturate_add(drop_count_q[lane][reason], SHOT_ID_W'(drop_event[lane][reason]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_frame_q <= '0;
    end else if (stat.frame_done) begin
      last_frame_q <= stat.frame_done_number;
    end
  end

  // Interrupts
  logic [IRQS-1:0] irq_set;
  logic [IRQS-1:0] irq_clear;
  logic counter_reach;

  assign counter_reach = (|drop_reach) || frame_reach || overrun_reach || missing_reach
      || dup_reach || id_error_reach || fog_reach || rain_reach;

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_FRAME_DONE] = stat.frame_done;
    irq_set[IRQ_OVERRUN]    = stat.frame_dropped;
    for (int lane = 0; lane < LANES; lane++) begin
      if (drop_event[lane][DROP_PARITY]) begin
        irq_set[IRQ_PARITY] = 1'b1;
      end
    end
    irq_set[IRQ_HOT]        = stat.hot_set;
    irq_set[IRQ_SHOT_ID]    = stat.dup_shot || stat.id_error || (stat.missing_add != '0);
    irq_set[IRQ_SATURATION] = stat.bin_saturated || (counter_reach && !stat_clear);
    irq_set[IRQ_SNAPSHOT]   = (SNAPSHOT_EN != 0) && stat.snap_done;
  end

  assign irq_clear = (write_ok && (reg_addr == REG_IRQ_STATUS)) ? pwdata[IRQS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  logic unused_inputs;
  assign unused_inputs = ^{
    pprot, paddr[1:0], ctrl.tokens[TOKEN_DEPTH:4], drop_offset[11:9], drop_offset[1:0]
  };

endmodule
