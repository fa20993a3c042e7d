// Mirror phase tracker: accepts the edges of the synchronized sense comparator behind a deglitch
// blank, measures every period and its first half, checks them and runs the lock states.
// We keep the running period, its distance from the previous period and the duty error as counters
// that step with the edges, so every check at an accepted rising edge is one compare of a register
// against a setting, and the state after the coming edge is ready early in the cycle.
module kl_sc_tracker
  import kl_sc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sense_i,
    input logic                  ok_i,
          kl_sc_cfg_if.tracker   cfg,
          kl_sc_slot_if.tracker  slot,
          kl_sc_track_if.tracker track
);

  // Signed differences of two periods, with room for twice a half period
  localparam int DIFF_W = PERIOD_W + 2;
  localparam logic [LOCK_W-1:0] GOOD_MAX = '1;

  // Lock state
  lock_state_e                 state_q;
  lock_state_e                 state_d;
  logic                        tracking;
  logic                        enter_acquire;
  logic                        fault_enter;
  logic                        lock_enter;

  // Edge acceptance
  logic                        reference_q;
  logic         [PERIOD_W-1:0] elapsed_q;
  logic                        past_blank;
  logic                        accept;
  logic                        rise;
  logic                        fall;
  logic                        stall;
  logic                        ok_low;
  logic                        lose_run;

  // Running period and its checks
  logic                        rise_known_q;
  logic         [PERIOD_W-1:0] period_run_q;
  logic         [PERIOD_W-1:0] half_run_q;
  logic                        period_full_q;
  logic                        period_step;
  logic                        measure;
  logic                        last_known_q;
  logic         [PERIOD_W-1:0] last_period_q;
  logic         [PERIOD_W-1:0] last_period_d;
  logic         [PERIOD_W-1:0] last_period_next;
  logic signed  [  DIFF_W-1:0] jump_over_q;
  logic signed  [  DIFF_W-1:0] jump_under_q;
  logic signed  [  DIFF_W-1:0] duty_over_q;
  logic signed  [  DIFF_W-1:0] duty_under_q;
  logic signed  [  DIFF_W-1:0] jump_limit;
  logic signed  [  DIFF_W-1:0] duty_limit;
  logic                        range_bad;
  logic                        jump_bad;
  logic                        duty_bad;
  logic                        period_bad;
  logic                        period_good;

  // Results
  logic         [  LOCK_W-1:0] good_q;
  logic         [  LOCK_W-1:0] good_up;
  logic         [  LOCK_W-1:0] lock_periods;
  logic                        lock_ready;
  logic         [ GROUP_W-1:0] period_count_q;
  logic         [PERIOD_W-1:0] period_q;
  logic         [PERIOD_W-1:0] half_q;
  fault_cause_t                found;
  fault_cause_t                cause_q;
  logic                        arm_q;

  // Edge acceptance
  // A change is accepted once more than BLANK edges have passed since the last accepted edge, and
  // a stall is an edge at least EDGE_TIMEOUT after it at which nothing is accepted.
  assign tracking = (state_q == ST_ACQUIRE) || (state_q == ST_LOCKED);
  assign past_blank = elapsed_q > PERIOD_W'(cfg.track.blank);
  assign accept = tracking && past_blank && (sense_i != reference_q);
  assign rise = accept && sense_i;
  assign fall = accept && !sense_i;
  assign stall = tracking && !accept && (elapsed_q >= cfg.track.edge_timeout);
  assign ok_low = tracking && !ok_i;
  assign lose_run = stall || ok_low;

  // Period checks
  // The counters hold T - T_prev, T_prev - T, 2H - T and T - 2H for a rising edge at the coming
  // edge, so the limits are compared as they stand, whenever they were written.
  assign period_step = !period_full_q;
  assign measure = rise && rise_known_q;
  assign jump_limit = DIFF_W'(cfg.track.t_jump);
  assign duty_limit = DIFF_W'({cfg.track.duty_tol, 1'b0});

  assign range_bad = (period_run_q < cfg.track.t_min) || (period_run_q > cfg.track.t_max);
  assign jump_bad = last_known_q && ((jump_over_q > jump_limit) || (jump_under_q > jump_limit));
  assign duty_bad = (duty_over_q > duty_limit) || (duty_under_q > duty_limit);
  assign period_bad = measure && (range_bad || jump_bad || duty_bad);
  assign period_good = measure && !(range_bad || jump_bad || duty_bad);

  // Lock
  assign good_up = (good_q == GOOD_MAX) ? good_q : good_q + 1'b1;
  assign lock_periods = (cfg.track.lock_periods == '0) ? LOCK_W'(1) : cfg.track.lock_periods;
  assign lock_ready = period_good && !ok_low && (good_up >= lock_periods);

  // Faults found at the coming edge, acted on while Locked
  assign found = '{
          unexpected: slot.unexpected,
          mirror_ok: ok_low,
          stall: stall,
          duty: measure && duty_bad,
          jump: measure && jump_bad,
          range: measure && range_bad
      };

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_OFF: begin
        state_d = ST_ACQUIRE;
      end
      ST_ACQUIRE: begin
        if (lock_ready) begin
          state_d = ST_LOCKED;
        end
      end
      ST_LOCKED: begin
        if (found != '0) begin
          state_d = ST_FAULT;
        end
      end
      ST_FAULT: begin
        if (cfg.fault_clear) begin
          state_d = ST_ACQUIRE;
        end
      end
    endcase
    if (!cfg.enable_d) begin
      state_d = ST_OFF;
    end
  end

  assign enter_acquire = (state_d == ST_ACQUIRE) && (state_q != ST_ACQUIRE);
  assign fault_enter = (state_q == ST_LOCKED) && (state_d == ST_FAULT);
  assign lock_enter = (state_q == ST_ACQUIRE) && (state_d == ST_LOCKED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_OFF;
      arm_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      arm_q   <= state_d == ST_LOCKED;
    end
  end

  // Reference level and edges since the last accepted edge
  // Entering Acquire takes the level seen at that edge as the reference, and a stall restarts
  // the count as if an edge had been accepted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_q <= 1'b0;
      elapsed_q   <= '0;
    end else begin
      if (enter_acquire || accept) begin
        reference_q <= sense_i;
      end
      if (enter_acquire || accept || stall) begin
        elapsed_q <= PERIOD_W'(1);
      end else if (elapsed_q != PERIOD_MAX) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // Running period and half
  // The saturation of the running period is kept in a flop of its own, because it steps all four
  // difference counters and a compare of 27 bits in front of them would lengthen their paths.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_known_q  <= 1'b0;
      period_run_q  <= '0;
      period_full_q <= 1'b0;
      half_run_q    <= '0;
    end else begin
      if (enter_acquire || lose_run) begin
        rise_known_q <= 1'b0;
      end else if (rise) begin
        rise_known_q <= 1'b1;
      end
      if (rise) begin
        period_run_q  <= PERIOD_W'(1);
        period_full_q <= 1'b0;
      end else if (period_step) begin
        period_run_q  <= period_run_q + 1'b1;
        period_full_q <= period_run_q == PERIOD_MAX - 1'b1;
      end
      if (fall) begin
        half_run_q <= period_run_q;
      end
    end
  end

  // Previous period and the jump counters
  // Every accepted rising edge restarts T at 1, so the jump counters restart at 1 - T_prev and
  // T_prev - 1 with T_prev as it stands after the edge. That T_prev is chosen by the registered
  // rise_known_q rather than by the edge decision, so the subtraction runs beside the compares.
  assign last_period_d = measure ? period_run_q : last_period_q;
  assign last_period_next = rise_known_q ? period_run_q : last_period_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_known_q  <= 1'b0;
      last_period_q <= '0;
      jump_over_q   <= '0;
      jump_under_q  <= '0;
    end else begin
      if (enter_acquire) begin
        last_known_q <= 1'b0;
      end else if (measure) begin
        last_known_q <= 1'b1;
      end
      last_period_q <= last_period_d;
      if (rise) begin
        jump_over_q  <= DIFF_W'(1) - DIFF_W'(last_period_next);
        jump_under_q <= DIFF_W'(last_period_next) - DIFF_W'(1);
      end else begin
        jump_over_q  <= jump_over_q + DIFF_W'(period_step);
        jump_under_q <= jump_under_q - DIFF_W'(period_step);
      end
    end
  end

  // Duty counters
  // At the falling edge H is the running period, and 2H - T for the next edge is H less the step
  // T is about to take.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      duty_over_q  <= '0;
      duty_under_q <= '0;
    end else if (fall) begin
      duty_over_q  <= DIFF_W'(period_run_q) - DIFF_W'(period_step);
      duty_under_q <= DIFF_W'(period_step) - DIFF_W'(period_run_q);
    end else begin
      duty_over_q  <= duty_over_q - DIFF_W'(period_step);
      duty_under_q <= duty_under_q + DIFF_W'(period_step);
    end
  end

  // Results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q       <= '0;
      half_q         <= '0;
      period_count_q <= '0;
    end else begin
      if (measure) begin
        period_q <= period_run_q;
        half_q   <= half_run_q;
      end
      if (rise) begin
        period_count_q <= period_count_q + 1'b1;
      end
    end
  end

  // Good periods
  // A run ends at a bad period, a stall or mirror OK low, in Locked as in Acquire. Off and Fault
  // keep the count for STATUS until Acquire starts again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good_q <= '0;
    end else if (enter_acquire || lose_run || period_bad) begin
      good_q <= '0;
    end else if (period_good) begin
      good_q <= good_up;
    end
  end

  // Fault causes
  // A cause found at the edge that enters Fault wins over a FAULT_CLEAR write at that edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_q <= '0;
    end else if (fault_enter) begin
      cause_q <= (cfg.fault_clear ? '0 : cause_q) | found;
    end else if (cfg.fault_clear) begin
      cause_q <= '0;
    end
  end

  // Outputs
  assign cfg.load             = (state_q != ST_LOCKED) || rise;

  assign track.state_q        = state_q;
  assign track.state_d        = state_d;
  assign track.rise           = rise;
  assign track.period_d       = period_run_q;
  assign track.period_q       = period_q;
  assign track.half_q         = half_q;
  assign track.period_count_q = period_count_q;
  assign track.good_count_q   = good_q;
  assign track.cause_q        = cause_q;
  assign track.arm_q          = arm_q;
  assign track.fault_enter    = fault_enter;
  assign track.lock_enter     = lock_enter;

endmodule
