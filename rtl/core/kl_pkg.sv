// Shared widths, types and record layout
package kl_pkg;

  // Geometry
  localparam int LANES = 16;
  localparam int LANE_W = 4;
  localparam int ENGINES = 2;
  localparam int BINS = 2048;
  localparam int BIN_W = 11;
  localparam int BIN_FIELD_W = 12;
  localparam int TS_W = 15;
  localparam int TS_FRAC_W = 3;
  localparam int BINS_PER_WORD = 4;
  localparam int WORDS = BINS / BINS_PER_WORD;
  localparam int WORD_ADDR_W = 9;
  localparam int CNT_W = 12;
  localparam int WORD_W = CNT_W * BINS_PER_WORD;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam int FIFO_DEPTH = 8;
  localparam int BANKS = 2;
  localparam int BANK_READ_LATENCY = 2;

  // Frames and shots
  localparam int SHOT_ID_W = 8;
  localparam int SPAN_W = 12;
  localparam int FRAME_W = 16;
  localparam int SPF_W = 9;
  localparam int SPF_MAX = 400;
  localparam int TIMEOUT_W = 16;
  localparam int HOT_W = 16;
  localparam int TOKEN_DEPTH = 8;
  localparam int TOKEN_BOUND = 5;
  localparam int RUN_MAX_DEFAULT = 2 ** FRAME_W - 1;
  localparam int STAT_W = 12;
  localparam logic [STAT_W-1:0] STAT_MAX = '1;

  // Drop reasons, in order of precedence
  typedef enum logic [2:0] {
    DROP_PARITY  = 3'd0,
    DROP_WINDOW  = 3'd1,
    DROP_HOT     = 3'd2,
    DROP_OVERRUN = 3'd3,
    DROP_FIFO    = 3'd4
  } kl_drop_e;
  localparam int DROP_REASONS = 5;

  // Datapath formats
  localparam int N_W = 16;  // shot span times SPAD count
  localparam int S_W = 23;  // running sum of raw counts
  localparam int D_W = 24;  // signed N - S
  localparam int C_W = 20;  // corrected count, UQ16.4
  localparam int C_FRAC = 4;
  localparam int Y_W = 24;  // filtered value, UQ20.4
  localparam int BLOCKS = 32;
  localparam int BLOCK_BINS = 64;
  localparam int BLOCK_SUM_W = 26;
  localparam int FLOOR_W = 20;  // UQ16.4
  localparam int SQRT_W = 13;  // UQ9.4
  localparam int AREA_W = 32;
  localparam int FRAC_W = 9;  // signed sub-bin offset, 1/256 bin
  localparam int RANGE_W = 20;
  localparam int MEAS_W = 6;
  localparam int INTENSITY_W = 16;
  localparam int WINDOW_HALF = 32;
  localparam int CANDS = 8;
  localparam int CAND_IDX_W = 3;
  localparam int SLOTS = 4;
  localparam int AMBIENT_W = 12;

  typedef enum logic [1:0] {
    CLASS_NONE      = 2'd0,
    CLASS_HARD      = 2'd1,
    CLASS_UNCERTAIN = 2'd2,
    CLASS_SOFT      = 2'd3
  } kl_class_e;

  // Parameter set, written over APB and frozen per frame at open
  typedef struct packed {
    logic [SPF_W-1:0]       shots_per_frame;
    logic [TIMEOUT_W-1:0]   listen_timeout;
    logic [BIN_W-1:0]       blank_end;
    logic [BIN_W-1:0]       range_limit;
    logic [HOT_W-1:0]       hot_limit;
    logic [7:0]             skip_max;
    logic [4:0]             spad_count;
    logic [15:0]            pileup_dmin;
    logic [3:0][7:0]        taps;
    logic [3:0]             filter_shift;
    logic [7:0]             thr_k;
    logic [7:0]             prom_k;
    logic [7:0]             keep_k;
    logic [FLOOR_W-1:0]     min_height;
    logic [FLOOR_W-1:0]     noise_min;
    logic [MEAS_W-1:0]      hard_width;
    logic [MEAS_W-1:0]      soft_width;
    logic [7:0]             hard_ratio;
    logic [7:0]             soft_ratio;
    logic [BIN_W-1:0]       near_bin;
    logic [4:0]             fog_k;
    logic [15:0]            range_scale;
    logic signed [15:0]     range_offset;
    logic [LANE_W-1:0]      snap_pixel;
    logic                   snap_enable;
    logic [MEAS_W-1:0]      base_half;
  } kl_param_t;

  // Parameter reset values
  localparam kl_param_t PARAM_RESET = '{
    shots_per_frame: 9'd64,
    listen_timeout: 16'd700,
    blank_end: 11'd0,
    range_limit: 11'd2047,
    hot_limit: 16'd0,
    skip_max: 8'd4,
    spad_count: 5'd1,
    pileup_dmin: 16'd8,
    taps: {8'd1, 8'd3, 8'd3, 8'd1},
    filter_shift: 4'd3,
    thr_k: 8'h40,
    prom_k: 8'h30,
    keep_k: 8'hC0,
    min_height: 20'h00030,
    noise_min: 20'h00010,
    hard_width: 6'd6,
    soft_width: 6'd12,
    hard_ratio: 8'h50,
    soft_ratio: 8'hA0,
    near_bin: 11'd333,
    fog_k: 5'd4,
    range_scale: 16'd38373,
    range_offset: -16'sd8,
    snap_pixel: 4'd0,
    snap_enable: 1'b0,
    base_half: 6'd8
  };

  // Shot tracker flags of one frame
  typedef struct packed {
    logic repeat_seen;
    logic skip_seen;
    logic id_error;
    logic long_span;
    logic short_frame;
  } kl_shot_flags_t;

  // Candidate from pass 2, as ranked in the eight-entry list
  typedef struct packed {
    logic [BIN_W-1:0]       bin;
    logic signed [FRAC_W-1:0] frac;
    logic [RANGE_W-1:0]     range;
    logic                   range_clamp;
    logic [Y_W-1:0]         peak;
    logic [INTENSITY_W-1:0] intensity;
    logic [MEAS_W-1:0]      width;
    logic [MEAS_W-1:0]      rise;
    kl_class_e              cls;
    logic                   protect;
  } kl_cand_t;

  // Per-pixel summary from pass 1
  typedef struct packed {
    logic [AMBIENT_W-1:0] ambient;
    logic                 pileup;
  } kl_pixel_info_t;

  // One output echo slot
  typedef struct packed {
    logic [BIN_W-1:0]       bin;
    logic                   range_clamp;
    logic                   protect;
    logic                   valid;
    kl_class_e              cls;
    logic [MEAS_W-1:0]      rise;
    logic [MEAS_W-1:0]      width;
    logic [INTENSITY_W-1:0] intensity;
    logic [RANGE_W-1:0]     range;
  } kl_echo_t;

  // Echo fields of a candidate as the weather stage stores them
  typedef struct packed {
    logic [BIN_W-1:0]       bin;
    logic                   range_clamp;
    logic                   protect;
    kl_class_e              cls;
    logic [MEAS_W-1:0]      rise;
    logic [MEAS_W-1:0]      width;
    logic [INTENSITY_W-1:0] intensity;
    logic [RANGE_W-1:0]     range;
  } kl_cand_echo_t;

  // Classifier result of one pixel
  typedef struct packed {
    logic [LANE_W-1:0]     pixel;
    logic [2:0]            echo_count;
    logic                  overflow;
    logic [AMBIENT_W-1:0]  ambient;
    logic [3:0]            suppressed;
    logic                  pileup;
    logic                  no_prev;
    kl_echo_t [SLOTS-1:0]  slots;
  } kl_pixel_rec_t;

  // Frame token
  typedef enum logic {
    TOKEN_BANK = 1'b0,
    TOKEN_RUN  = 1'b1
  } kl_token_kind_e;

  typedef struct packed {
    kl_token_kind_e     kind;
    logic               bank;
    logic [FRAME_W-1:0] frame;
    logic [FRAME_W-1:0] run_opened;
    logic [FRAME_W-1:0] run_closed;
    logic [FRAME_W-1:0] run_emitted;
    logic               run_ended;
  } kl_token_t;

  // Record beats
  localparam int BEAT_W = 64;
  localparam int RECORD_BEATS = 5;

  // Status beat fields (low bit, width)
  localparam int ST_FRAME_LSB = 0;
  localparam int ST_PIXEL_LSB = 16;
  localparam int ST_ECHOES_LSB = 20;
  localparam int ST_OVERFLOW_BIT = 23;
  localparam int ST_AMBIENT_LSB = 24;
  localparam int ST_DROPS_LSB = 36;
  localparam int ST_SUPPRESSED_LSB = 48;
  localparam int ST_OVERRUN_BIT = 52;
  localparam int ST_HOT_BIT = 53;
  localparam int ST_PILEUP_BIT = 54;
  localparam int ST_REPEAT_BIT = 55;
  localparam int ST_SKIP_BIT = 56;
  localparam int ST_ID_ERROR_BIT = 57;
  localparam int ST_LONG_BIT = 58;
  localparam int ST_SHORT_BIT = 59;
  localparam int ST_NO_PREV_BIT = 60;

  // Echo beat fields
  localparam int EC_RANGE_LSB = 0;
  localparam int EC_INTENSITY_LSB = 20;
  localparam int EC_WIDTH_LSB = 36;
  localparam int EC_RISE_LSB = 42;
  localparam int EC_CLASS_LSB = 48;
  localparam int EC_VALID_BIT = 50;
  localparam int EC_PROTECT_BIT = 51;
  localparam int EC_CLAMP_BIT = 52;
  localparam int EC_BIN_LSB = 53;

  // Snapshot
  localparam int SNAP_BEATS = WORDS + 1;

  // Interrupt sources
  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_OVERRUN = 1;
  localparam int IRQ_PARITY = 2;
  localparam int IRQ_HOT = 3;
  localparam int IRQ_SHOT_ID = 4;
  localparam int IRQ_SATURATION = 5;
  localparam int IRQ_SNAPSHOT = 6;
  localparam int IRQS = 7;

  // Register offsets
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_FRAME_COUNT = 12'h014;
  localparam logic [11:0] REG_OVERRUN_COUNT = 12'h018;
  localparam logic [11:0] REG_MISSING_COUNT = 12'h01C;
  localparam logic [11:0] REG_DUP_COUNT = 12'h020;
  localparam logic [11:0] REG_ID_ERROR_COUNT = 12'h024;
  localparam logic [11:0] REG_FOG_COUNT = 12'h028;
  localparam logic [11:0] REG_RAIN_COUNT = 12'h02C;
  localparam logic [11:0] REG_LAST_FRAME = 12'h030;
  localparam logic [11:0] REG_FRAME_CFG = 12'h040;
  localparam logic [11:0] REG_WINDOW = 12'h044;
  localparam logic [11:0] REG_HOT_CFG = 12'h048;
  localparam logic [11:0] REG_SHOT_CFG = 12'h04C;
  localparam logic [11:0] REG_PILEUP_CFG = 12'h050;
  localparam logic [11:0] REG_TAPS = 12'h054;
  localparam logic [11:0] REG_FILTER = 12'h058;
  localparam logic [11:0] REG_MIN_HEIGHT = 12'h05C;
  localparam logic [11:0] REG_NOISE_MIN = 12'h060;
  localparam logic [11:0] REG_CLASS_CFG = 12'h064;
  localparam logic [11:0] REG_WEATHER_CFG = 12'h068;
  localparam logic [11:0] REG_RANGE_CFG = 12'h06C;
  localparam logic [11:0] REG_SNAP_CFG = 12'h070;
  localparam logic [11:0] REG_DETECT_CFG = 12'h074;
  localparam logic [11:0] REG_DROP_BASE = 12'h100;
  localparam int REG_DROP_LANE_STRIDE = 32;

endpackage
