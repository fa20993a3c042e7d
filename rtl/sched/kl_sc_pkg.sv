// Shared widths, register map and record formats of the eye-safety shot scheduler
package kl_sc_pkg;

  // Mirror timing
  localparam int PERIOD_W = 27;
  localparam logic [PERIOD_W-1:0] PERIOD_MAX = '1;
  localparam int PHASE_W = 24;
  localparam int BLANK_W = 16;
  localparam int LOCK_W = 8;
  localparam int OFFSET_W = 16;
  localparam int SYNC_EDGES = 2;  // first sampled at k, seen by the tracker at k + 2

  // Slots and segments
  localparam int TIME_W = 32;
  localparam int SEGMENTS = 128;
  localparam int SEG_ADDR_W = 7;
  localparam int SEG_W = 64;
  localparam int REGION_W = 6;
  localparam int REGIONS = 64;
  localparam int SLOT_MIN_W = 16;
  localparam int SLOT_MIN_FLOOR = 834;
  localparam int STEP_EDGES = 16;  // a planner step is ready 16 edges after the previous one resolved
  localparam int SHOTS_W = 9;
  localparam int ID_W = 8;

  // Frame log
  localparam int LOG_DEPTH = 16;
  localparam int LOG_LEVEL_W = 5;
  localparam int GROUP_W = 16;
  localparam int LOG_COUNT_W = 10;

  // Energy governor
  localparam int CREDIT_W = 26;
  localparam int ENERGY_W = 24;
  localparam int PULSE_W = 16;
  localparam int REFILL_PERIOD_W = 24;
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};

  // Emission windows
  localparam int WINDOW_W = 12;

  // Statistics
  localparam int SC_CNT_W = 16;
  localparam logic [SC_CNT_W-1:0] SC_CNT_MAX = '1;

  // APB
  localparam int SC_ADDR_W = 12;
  localparam int SC_DATA_W = 32;

  // Register offsets
  localparam logic [SC_ADDR_W-1:0] SC_CTRL = 12'h000;
  localparam logic [SC_ADDR_W-1:0] SC_STATUS = 12'h004;
  localparam logic [SC_ADDR_W-1:0] SC_IRQ_STATUS = 12'h008;
  localparam logic [SC_ADDR_W-1:0] SC_IRQ_ENABLE = 12'h00C;
  localparam logic [SC_ADDR_W-1:0] SC_FAULT_CAUSE = 12'h010;
  localparam logic [SC_ADDR_W-1:0] SC_PERIOD = 12'h014;
  localparam logic [SC_ADDR_W-1:0] SC_HALF = 12'h018;
  localparam logic [SC_ADDR_W-1:0] SC_PERIOD_COUNT = 12'h01C;
  localparam logic [SC_ADDR_W-1:0] SC_T_MIN = 12'h020;
  localparam logic [SC_ADDR_W-1:0] SC_T_MAX = 12'h024;
  localparam logic [SC_ADDR_W-1:0] SC_T_JUMP = 12'h028;
  localparam logic [SC_ADDR_W-1:0] SC_DUTY_TOL = 12'h02C;
  localparam logic [SC_ADDR_W-1:0] SC_EDGE_TIMEOUT = 12'h030;
  localparam logic [SC_ADDR_W-1:0] SC_TRACK = 12'h034;
  localparam logic [SC_ADDR_W-1:0] SC_OFFSET = 12'h040;
  localparam logic [SC_ADDR_W-1:0] SC_SLOT_MIN = 12'h044;
  localparam logic [SC_ADDR_W-1:0] SC_FRAME_SHOTS = 12'h048;
  localparam logic [SC_ADDR_W-1:0] SC_WINDOWS = 12'h04C;
  localparam logic [SC_ADDR_W-1:0] SC_PULSE_ENERGY = 12'h050;
  localparam logic [SC_ADDR_W-1:0] SC_REFILL_PERIOD = 12'h054;
  localparam logic [SC_ADDR_W-1:0] SC_REGION_CAP = 12'h058;
  localparam logic [SC_ADDR_W-1:0] SC_REGION_REFILL = 12'h05C;
  localparam logic [SC_ADDR_W-1:0] SC_GLOBAL_CAP = 12'h060;
  localparam logic [SC_ADDR_W-1:0] SC_GLOBAL_REFILL = 12'h064;
  localparam logic [SC_ADDR_W-1:0] SC_LANDING_LEAD = 12'h068;
  localparam logic [SC_ADDR_W-1:0] SC_STROBE_COUNT = 12'h080;
  localparam logic [SC_ADDR_W-1:0] SC_FIRED_COUNT = 12'h084;
  localparam logic [SC_ADDR_W-1:0] SC_DENIED_COUNT = 12'h088;
  localparam logic [SC_ADDR_W-1:0] SC_LATE_COUNT = 12'h08C;
  localparam logic [SC_ADDR_W-1:0] SC_SPACING_COUNT = 12'h090;
  localparam logic [SC_ADDR_W-1:0] SC_MISSED_COUNT = 12'h094;
  localparam logic [SC_ADDR_W-1:0] SC_FILL_COUNT = 12'h098;
  localparam logic [SC_ADDR_W-1:0] SC_EMIT_COUNT = 12'h09C;
  localparam logic [SC_ADDR_W-1:0] SC_MISSING_COUNT = 12'h0A0;
  localparam logic [SC_ADDR_W-1:0] SC_UNEXPECTED_COUNT = 12'h0A4;
  localparam logic [SC_ADDR_W-1:0] SC_LOG_OVERFLOW_COUNT = 12'h0A8;
  localparam logic [SC_ADDR_W-1:0] SC_LOG_GROUP = 12'h0C0;
  localparam logic [SC_ADDR_W-1:0] SC_LOG_PHASE = 12'h0C4;
  localparam logic [SC_ADDR_W-1:0] SC_LOG_COUNTS = 12'h0C8;
  localparam logic [SC_ADDR_W-1:0] SC_GLOBAL_CREDIT = 12'h0E0;
  localparam logic [SC_ADDR_W-1:0] SC_REGION_CREDIT_BASE = 12'h100;  // 64 words
  localparam logic [SC_ADDR_W-1:0] SC_SEG_BASE = 12'h800;  // 128 entries of two words

  // CTRL fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_FAULT_CLEAR = 1;
  localparam int CTRL_SWAP = 2;
  localparam int CTRL_STAT_CLEAR = 3;
  localparam int CTRL_LOG_POP = 4;

  // IRQ_STATUS fields
  localparam int IRQ_FAULT = 0;
  localparam int IRQ_LOCK = 1;
  localparam int IRQ_MISSING = 2;
  localparam int IRQ_UNEXPECTED = 3;
  localparam int IRQ_DENIED = 4;
  localparam int IRQ_SKIP = 5;
  localparam int IRQ_LOG = 6;
  localparam int IRQ_LOG_OVERFLOW = 7;
  localparam int IRQ_SATURATION = 8;
  localparam int IRQ_W = 9;

  // Reset values of the settings
  localparam logic [PERIOD_W-1:0] T_MIN_RESET = '0;
  localparam logic [PERIOD_W-1:0] T_MAX_RESET = '1;
  localparam logic [PERIOD_W-1:0] T_JUMP_RESET = '1;
  localparam logic [PERIOD_W-1:0] DUTY_TOL_RESET = '1;
  localparam logic [PERIOD_W-1:0] EDGE_TIMEOUT_RESET = '1;
  localparam logic [BLANK_W-1:0] BLANK_RESET = 16'd64;
  localparam logic [LOCK_W-1:0] LOCK_PERIODS_RESET = 8'd4;
  localparam logic [SLOT_MIN_W-1:0] SLOT_MIN_RESET = 16'd834;
  localparam logic [SHOTS_W-1:0] FRAME_SHOTS_RESET = 9'd64;
  localparam logic [WINDOW_W-1:0] EMIT_WINDOW_RESET = 12'd512;
  localparam logic [WINDOW_W-1:0] LANDING_WINDOW_RESET = 12'd400;
  localparam logic [WINDOW_W-1:0] LANDING_LEAD_RESET = 12'd32;
  localparam logic [REFILL_PERIOD_W-1:0] REFILL_PERIOD_RESET = 24'd3330;
  localparam logic [PULSE_W-1:0] PULSE_ENERGY_RESET = 16'd1;

  // Tracker states
  typedef enum logic [1:0] {
    ST_OFF     = 2'd0,
    ST_ACQUIRE = 2'd1,
    ST_LOCKED  = 2'd2,
    ST_FAULT   = 2'd3
  } lock_state_e;

  // Fault causes, in FAULT_CAUSE bit order
  typedef struct packed {
    logic unexpected;
    logic mirror_ok;
    logic stall;
    logic duty;
    logic jump;
    logic range;
  } fault_cause_t;

  // Segment table entry: SEG_HI[23:0] is the step, SEG_LO holds the rest
  typedef struct packed {
    logic [7:0]          reserved;
    logic [PHASE_W-1:0]  step;
    logic                last;
    logic                fire;
    logic [REGION_W-1:0] region;
    logic [PHASE_W-1:0]  start;
  } segment_t;

  // How a group ended
  typedef enum logic [1:0] {
    END_FULL      = 2'd0,
    END_NO_FIRE   = 2'd1,
    END_FAULT     = 2'd2,
    END_DISABLE   = 2'd3
  } group_end_e;

  // Frame log entry
  typedef struct packed {
    logic [GROUP_W-1:0]     group;
    logic [GROUP_W-1:0]     period_count;
    logic [PHASE_W-1:0]     first_phase;
    logic [LOG_COUNT_W-1:0] fired;
    logic [LOG_COUNT_W-1:0] denied;
    logic [LOG_COUNT_W-1:0] filled;
    group_end_e             group_end;
  } log_entry_t;

  // Tracker settings, in effect from the edge after their write
  typedef struct packed {
    logic [PERIOD_W-1:0] t_min;
    logic [PERIOD_W-1:0] t_max;
    logic [PERIOD_W-1:0] t_jump;
    logic [PERIOD_W-1:0] duty_tol;
    logic [PERIOD_W-1:0] edge_timeout;
    logic [BLANK_W-1:0]  blank;
    logic [LOCK_W-1:0]   lock_periods;
  } track_cfg_t;

  // Shadowed settings, loaded at a rising edge while Locked and at every edge otherwise
  typedef struct packed {
    logic signed [OFFSET_W-1:0] offset;
    logic [SLOT_MIN_W-1:0]      slot_min;
    logic [SHOTS_W-1:0]         frame_shots;
    logic [WINDOW_W-1:0]        emit_window;
    logic [WINDOW_W-1:0]        landing_window;
    logic [PULSE_W-1:0]         pulse_energy;
    logic [REFILL_PERIOD_W-1:0] refill_period;
    logic [ENERGY_W-1:0]        region_cap;
    logic [ENERGY_W-1:0]        region_refill;
    logic [ENERGY_W-1:0]        global_cap;
    logic [ENERGY_W-1:0]        global_refill;
    logic [WINDOW_W-1:0]        landing_lead;
  } sched_cfg_t;

endpackage
