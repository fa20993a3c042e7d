// Mirror phase tracker and emission monitor testbench, checked every edge against a model that
// keeps absolute edge numbers
module tb_kl_sc_tracker;
  import kl_sc_pkg::*;

  localparam int HALF_PERIOD = 1;
  localparam int SCENES = 120;
  localparam int SCENE_EDGES_MIN = 6_000;
  localparam int SCENE_EDGES_MAX = 30_000;
  localparam int ERRORS_SHOWN = 20;
  localparam longint PERIOD_LIMIT = (longint'(1) << PERIOD_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sense = 1'b0;
  logic ok = 1'b1;
  logic toggle = 1'b0;
  logic fire_want = 1'b0;

  kl_sc_cfg_if u_cfg_if ();
  kl_sc_slot_if u_slot_if ();
  kl_sc_track_if u_track_if ();
  kl_sc_stat_if u_stat_if ();

  // Devices under test
  kl_sc_tracker u_tracker (
      .clk    (clk),
      .rst_n  (rst_n),
      .sense_i(sense),
      .ok_i   (ok),
      .cfg    (u_cfg_if),
      .slot   (u_slot_if),
      .track  (u_track_if)
  );

  kl_sc_emit u_emit (
      .clk     (clk),
      .rst_n   (rst_n),
      .toggle_i(toggle),
      .cfg     (u_cfg_if),
      .track   (u_track_if),
      .slot    (u_slot_if),
      .stat    (u_stat_if)
  );

  // The planner's fire rule: Locked before and after the edge
  assign u_slot_if.fired = fire_want && (u_track_if.state_q == ST_LOCKED) &&
      (u_track_if.state_d == ST_LOCKED);

  always #(HALF_PERIOD) clk = ~clk;

  // Settings and control as the register file would present them
  logic enable_q = 1'b0;
  logic enable_d = 1'b0;
  logic fault_clear = 1'b0;
  track_cfg_t track_cfg;
  sched_cfg_t active_cfg;

  assign u_cfg_if.enable_q = enable_q;
  assign u_cfg_if.enable_d = enable_d;
  assign u_cfg_if.fault_clear = fault_clear;
  assign u_cfg_if.track = track_cfg;
  assign u_cfg_if.active = active_cfg;

  // Model of the tracker
  lock_state_e m_state;
  bit m_reference;
  longint m_accepted;
  bit m_rise_known;
  longint m_rise;
  longint m_fall;
  bit m_last_known;
  longint m_last_period;
  int m_good;
  bit [5:0] m_cause;
  longint m_period;
  longint m_half;
  int m_period_count;
  bit m_arm;

  // Model of the emission windows
  bit m_level;
  bit m_open;
  longint m_window_end;
  bit m_taken;

  // Predictions for the coming edge
  lock_state_e p_state_d;
  bit p_accept;
  bit p_rise;
  bit p_measure;
  bit p_stall;
  bit p_ok_low;
  bit p_bad;
  bit p_good;
  longint p_period;
  longint p_half;
  bit [5:0] p_found;
  bit p_fault_enter;
  bit p_lock_enter;
  bit p_enter_acquire;
  bit p_load;
  bit p_fired;
  bit p_emission;
  bit p_expected;
  bit p_unexpected;
  bit p_missing;
  bit p_closing;

  // Stimulus state
  longint edge_number = 0;
  longint next_cross;
  bit true_level;
  longint chatter_until;
  int mirror_period;
  int mirror_duty;
  int jitter;
  int chatter;
  bit mirror_stopped;
  int drift;
  bit calm;
  bit ok_at_crossing;
  longint pulse_due[$];

  // Bookkeeping
  int errors = 0;
  longint checks = 0;
  int hits_lock = 0;
  int hits_measure = 0;
  int hits_bad_acquire = 0;
  int hits_cause[6] = '{default: 0};
  int hits_stall_acquire = 0;
  int hits_ok_acquire = 0;
  int hits_clear = 0;
  int hits_disable_locked = 0;
  int hits_expected = 0;
  int hits_missing = 0;
  int hits_unexpected = 0;
  int hits_fired = 0;
  int hits_close_by_fire = 0;
  int hits_emit_at_close = 0;
  int hits_good_max = 0;
  int hits_reset = 0;
  int hits_ok_at_lock = 0;
  int hits_saturated = 0;

  function automatic longint saturate(input longint value);
    return (value > PERIOD_LIMIT) ? PERIOD_LIMIT : value;
  endfunction

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $error("edge %0d: %s", edge_number, what);
    end
  endtask

  task automatic model_reset();
    m_state = ST_OFF;
    m_reference = 1'b0;
    m_accepted = 0;
    m_rise_known = 1'b0;
    m_rise = 0;
    m_fall = 0;
    m_last_known = 1'b0;
    m_last_period = 0;
    m_good = 0;
    m_cause = '0;
    m_period = 0;
    m_half = 0;
    m_period_count = 0;
    m_arm = 1'b0;
    m_open = 1'b0;
    m_taken = 1'b0;
    m_window_end = 0;
  endtask

  // What the spec asks of the coming edge, from absolute edge numbers
  task automatic model_predict();
    longint n;
    longint since;
    int lock_least;
    int window;
    bit tracking;
    bit range_bad;
    bit jump_bad;
    bit duty_bad;
    bit found_any;

    n = edge_number;
    tracking = (m_state == ST_ACQUIRE) || (m_state == ST_LOCKED);
    since = n - m_accepted;

    // Emissions first, because an unexpected one is a fault at this edge
    p_emission = toggle != m_level;
    p_expected = p_emission && m_open && !m_taken;
    p_unexpected = p_emission && !p_expected;

    p_accept = tracking && (since > longint'(track_cfg.blank)) && (sense != m_reference);
    p_rise = p_accept && sense;
    p_measure = p_rise && m_rise_known;
    p_period = saturate(n - m_rise);
    p_half = saturate(m_fall - m_rise);
    range_bad = (p_period < longint'(track_cfg.t_min)) || (p_period > longint'(track_cfg.t_max));
    jump_bad = m_last_known && (magnitude(p_period - m_last_period) > longint'(track_cfg.t_jump));
    duty_bad = magnitude(2 * p_half - p_period) > 2 * longint'(track_cfg.duty_tol);
    p_bad = p_measure && (range_bad || jump_bad || duty_bad);
    p_good = p_measure && !p_bad;
    p_stall = tracking && !p_accept && (since >= longint'(track_cfg.edge_timeout));
    p_ok_low = tracking && !ok;
    p_found = {
      p_unexpected,
      p_ok_low,
      p_stall,
      p_measure && duty_bad,
      p_measure && jump_bad,
      p_measure && range_bad
    };
    found_any = p_found != '0;
    lock_least = (track_cfg.lock_periods == 0) ? 1 : int'(track_cfg.lock_periods);

    case (m_state)
      ST_OFF: p_state_d = ST_ACQUIRE;
      ST_ACQUIRE:
      p_state_d = (p_good && !p_ok_low && ((m_good + 1 > 255 ? 255 : m_good + 1) >= lock_least)) ?
          ST_LOCKED : ST_ACQUIRE;
      ST_LOCKED: p_state_d = found_any ? ST_FAULT : ST_LOCKED;
      default: p_state_d = fault_clear ? ST_ACQUIRE : ST_FAULT;
    endcase
    if (!enable_d) begin
      p_state_d = ST_OFF;
    end
    p_fault_enter = (m_state == ST_LOCKED) && (p_state_d == ST_FAULT);
    p_lock_enter = (m_state == ST_ACQUIRE) && (p_state_d == ST_LOCKED);
    p_enter_acquire = (p_state_d == ST_ACQUIRE) && (m_state != ST_ACQUIRE);
    p_load = (m_state != ST_LOCKED) || p_rise;
    p_fired = fire_want && (m_state == ST_LOCKED) && (p_state_d == ST_LOCKED);

    p_closing = m_open && (p_fired || (n == m_window_end));
    p_missing = p_closing && !m_taken && !p_emission;
    window = (active_cfg.emit_window == 0) ? 1 : int'(active_cfg.emit_window);
    if (p_fired) begin
      latency_pick(window);
    end
  endtask

  // Laser driver: one toggle for a fired strobe, sometimes late, sometimes none
  task automatic latency_pick(input int window);
    int roll;
    roll = calm ? 99 : $urandom_range(99);
    if (roll < 4) begin
      return;
    end
    if (roll < 8) begin
      pulse_due.push_back(edge_number + window + 1 + $urandom_range(20));
    end else begin
      pulse_due.push_back(edge_number + 1 + $urandom_range(window - 1));
    end
  endtask

  task automatic model_update();
    longint n;
    int window;
    n = edge_number;
    window = (active_cfg.emit_window == 0) ? 1 : int'(active_cfg.emit_window);

    // Emission windows
    if (p_fired) begin
      m_open = 1'b1;
      m_taken = 1'b0;
      m_window_end = n + window;
    end else if (p_closing) begin
      m_open = 1'b0;
    end else if (m_open && p_expected) begin
      m_taken = 1'b1;
    end

    // Tracker
    if (p_enter_acquire) begin
      m_reference = sense;
      m_accepted = n;
      m_rise_known = 1'b0;
      m_last_known = 1'b0;
      m_good = 0;
    end else if ((m_state == ST_ACQUIRE) || (m_state == ST_LOCKED)) begin
      if (p_accept) begin
        m_reference = sense;
        m_accepted  = n;
        if (p_rise) begin
          if (p_measure) begin
            m_period = p_period;
            m_half = p_half;
            m_last_period = p_period;
            m_last_known = 1'b1;
          end
          m_rise = n;
          m_rise_known = 1'b1;
        end else begin
          m_fall = n;
        end
      end
      if (p_stall) begin
        m_accepted = n;
      end
      if (p_stall || p_ok_low) begin
        m_rise_known = 1'b0;
        m_good = 0;
      end else if (p_bad) begin
        m_good = 0;
      end else if (p_good && (m_good < 255)) begin
        m_good++;
      end
    end
    if (p_rise) begin
      m_period_count = (m_period_count + 1) % 65536;
    end
    if (p_fault_enter) begin
      m_cause = (fault_clear ? 6'b0 : m_cause) | p_found;
    end else if (fault_clear) begin
      m_cause = '0;
    end
    m_state = p_state_d;
    m_arm   = p_state_d == ST_LOCKED;
  endtask

  task automatic check_comb();
    checks++;
    if (u_track_if.state_d !== p_state_d) begin
      fail($sformatf("state_d %0d, expected %0d", u_track_if.state_d, p_state_d));
    end
    if (u_track_if.rise !== p_rise) begin
      fail($sformatf("rise %0b, expected %0b", u_track_if.rise, p_rise));
    end
    if (p_rise && p_measure && (u_track_if.period_d !== PERIOD_W'(p_period))) begin
      fail($sformatf("period_d %0d, expected %0d", u_track_if.period_d, p_period));
    end
    if (u_cfg_if.load !== p_load) begin
      fail($sformatf("load %0b, expected %0b", u_cfg_if.load, p_load));
    end
    if (u_track_if.fault_enter !== p_fault_enter) begin
      fail($sformatf("fault_enter %0b, expected %0b", u_track_if.fault_enter, p_fault_enter));
    end
    if (u_track_if.lock_enter !== p_lock_enter) begin
      fail($sformatf("lock_enter %0b, expected %0b", u_track_if.lock_enter, p_lock_enter));
    end
    if (u_slot_if.fired !== p_fired) begin
      fail($sformatf("fired %0b, expected %0b", u_slot_if.fired, p_fired));
    end
    if ((u_slot_if.unexpected !== p_unexpected) || (u_stat_if.unexpected !== p_unexpected)) begin
      fail($sformatf("unexpected %0b, expected %0b", u_slot_if.unexpected, p_unexpected));
    end
    if (u_stat_if.emission !== p_emission) begin
      fail($sformatf("emission %0b, expected %0b", u_stat_if.emission, p_emission));
    end
    if (u_stat_if.missing !== p_missing) begin
      fail($sformatf("missing %0b, expected %0b", u_stat_if.missing, p_missing));
    end
  endtask

  task automatic check_registered();
    if (u_track_if.state_q !== m_state) begin
      fail($sformatf("state_q %0d, expected %0d", u_track_if.state_q, m_state));
    end
    if (u_track_if.arm_q !== m_arm) begin
      fail($sformatf("arm %0b, expected %0b", u_track_if.arm_q, m_arm));
    end
    if (u_track_if.cause_q !== fault_cause_t'(m_cause)) begin
      fail($sformatf("cause %b, expected %b", u_track_if.cause_q, m_cause));
    end
    if (u_track_if.good_count_q !== LOCK_W'(m_good)) begin
      fail($sformatf("good %0d, expected %0d", u_track_if.good_count_q, m_good));
    end
    if (u_track_if.period_count_q !== GROUP_W'(m_period_count)) begin
      fail($sformatf("period count %0d, expected %0d", u_track_if.period_count_q, m_period_count));
    end
    if ((u_track_if.period_q !== PERIOD_W'(m_period)) || (u_track_if.half_q !== PERIOD_W'(m_half)))
        begin
      fail($sformatf(
           "period %0d half %0d, expected %0d %0d",
           u_track_if.period_q,
           u_track_if.half_q,
           m_period,
           m_half
           ));
    end
  endtask

  task automatic count_hits();
    if (p_lock_enter) hits_lock++;
    if (p_measure) hits_measure++;
    if (p_bad && (m_state == ST_ACQUIRE)) hits_bad_acquire++;
    if (p_stall && (m_state == ST_ACQUIRE)) hits_stall_acquire++;
    if (p_ok_low && (m_state == ST_ACQUIRE)) hits_ok_acquire++;
    if (p_fault_enter) begin
      for (int cause = 0; cause < 6; cause++) begin
        if (p_found[cause]) hits_cause[cause]++;
      end
    end
    if (fault_clear && (m_state == ST_FAULT) && enable_d) hits_clear++;
    if (!enable_d && (m_state == ST_LOCKED)) hits_disable_locked++;
    if (p_expected) hits_expected++;
    if (p_missing) hits_missing++;
    if (p_unexpected) hits_unexpected++;
    if (p_fired) hits_fired++;
    if (p_fired && m_open) hits_close_by_fire++;
    if (p_closing && p_expected) hits_emit_at_close++;
    if (m_good == 255) hits_good_max++;
    if (p_measure && (p_period == PERIOD_LIMIT)) hits_saturated++;
    if (p_good && p_ok_low && (m_state == ST_ACQUIRE) && (m_good + 1 >= int'(track_cfg.lock_periods)))
      hits_ok_at_lock++;
  endtask

  // Scene settings
  task automatic scene_setup(input int scene);
    int style;
    style = scene % 10;
    mirror_period = 120 + $urandom_range(480);
    mirror_duty = 50;
    jitter = $urandom_range(3);
    chatter = $urandom_range(8);
    drift = 0;
    mirror_stopped = 1'b0;
    calm = 1'b0;
    ok_at_crossing = 1'b0;

    track_cfg.t_min = PERIOD_W'(mirror_period - 20);
    track_cfg.t_max = PERIOD_W'(mirror_period + 20);
    track_cfg.t_jump = PERIOD_W'(12);
    track_cfg.duty_tol = PERIOD_W'(12);
    track_cfg.edge_timeout = PERIOD_W'(mirror_period);
    track_cfg.blank = BLANK_W'(mirror_period / 4);
    track_cfg.lock_periods = LOCK_W'($urandom_range(6));
    active_cfg = '0;
    active_cfg.emit_window = WINDOW_W'(1 + $urandom_range(60));
    if ($urandom_range(9) == 0) begin
      active_cfg.emit_window = '0;
    end

    case (style)
      0: begin
        // Tight limits, so periods often fail
        track_cfg.t_jump   = PERIOD_W'($urandom_range(3));
        track_cfg.duty_tol = PERIOD_W'($urandom_range(3));
      end
      1: begin
        // No blank, so chatter is accepted
        track_cfg.blank = '0;
        chatter = 2 + $urandom_range(4);
      end
      2: begin
        // Period drifts out of range
        drift = $urandom_range(1) ? 1 : -1;
      end
      3: begin
        // Uneven duty
        mirror_duty = 40 + $urandom_range(20);
        track_cfg.duty_tol = PERIOD_W'($urandom_range(30));
      end
      4: begin
        // Short timeout
        track_cfg.edge_timeout = PERIOD_W'(mirror_period / 3 + $urandom_range(mirror_period / 2));
      end
      6: begin
        // Mirror OK glitches at crossings, loose limits
        ok_at_crossing = 1'b1;
        track_cfg.t_jump = PERIOD_W'(40);
        track_cfg.duty_tol = PERIOD_W'(40);
        track_cfg.lock_periods = LOCK_W'($urandom_range(1));
      end
      5: begin
        // Everything allowed, long lock
        track_cfg.t_min = '0;
        track_cfg.t_max = '1;
        track_cfg.t_jump = '1;
        track_cfg.duty_tol = '1;
        track_cfg.edge_timeout = '1;
        track_cfg.lock_periods = LOCK_W'(200 + $urandom_range(55));
        active_cfg.emit_window = WINDOW_W'(4000 + $urandom_range(95));
      end
      default: begin
      end
    endcase
    if ((scene % 7) == 3) begin
      // A clean mirror, long enough that the good count saturates
      calm = 1'b1;
      mirror_period = 60 + $urandom_range(40);
      track_cfg = '{
          t_min: '0,
          t_max: '1,
          t_jump: PERIOD_W'(20),
          duty_tol: PERIOD_W'(20),
          edge_timeout: PERIOD_W'(1000),
          blank: BLANK_W'(10),
          lock_periods: LOCK_W'(1)
      };
      chatter = 2;
      jitter = 1;
      active_cfg.emit_window = WINDOW_W'(1 + $urandom_range(30));
    end
    next_cross = edge_number + 5 + $urandom_range(mirror_period);
  endtask

  // A mirror so slow that the period saturates, while each half stays below the timeout
  task automatic saturate_setup();
    calm = 1'b1;
    ok_at_crossing = 1'b0;
    mirror_period = (1 << PERIOD_W) + 20;
    mirror_duty = 50;
    jitter = 0;
    chatter = 0;
    drift = 0;
    mirror_stopped = 1'b0;
    track_cfg = '{
        t_min: '0,
        t_max: '1,
        t_jump: '1,
        duty_tol: '1,
        edge_timeout: '1,
        blank: BLANK_W'(10),
        lock_periods: LOCK_W'(1)
    };
    active_cfg.emit_window = WINDOW_W'(10);
    next_cross = edge_number + 5;
  endtask

  // Mirror: the true sign flips at each crossing, with chatter around it
  task automatic mirror_step();
    int half;
    if (!mirror_stopped && (edge_number >= next_cross)) begin
      true_level = !true_level;
      if (drift != 0) begin
        mirror_period = mirror_period + drift;
        if (mirror_period < 40) begin
          mirror_period = 40;
        end
      end
      half = true_level ? int'(longint'(mirror_period) * mirror_duty / 100) :
          int'(mirror_period - longint'(mirror_period) * mirror_duty / 100);
      next_cross = edge_number + half + $urandom_range(2 * jitter) - jitter;
      if (next_cross <= edge_number) begin
        next_cross = edge_number + 1;
      end
      chatter_until = edge_number + chatter;
      if (ok_at_crossing && ($urandom_range(1) == 0)) begin
        ok = 1'b0;
      end
    end
    sense = (edge_number < chatter_until) ? 1'($urandom_range(1)) : true_level;
  endtask

  // Random events of one edge
  task automatic events_step();
    int roll;
    roll = $urandom_range(9999);

    // Control
    enable_q = enable_d;
    fault_clear = 1'b0;
    if ((m_state == ST_FAULT) && ($urandom_range(299) == 0)) begin
      fault_clear = 1'b1;
    end else if ($urandom_range(4999) == 0) begin
      fault_clear = 1'b1;
    end
    if (calm) begin
      enable_d = 1'b1;
      ok = 1'b1;
      fire_want = !m_open && (pulse_due.size() == 0) && ($urandom_range(39) == 0);
      if ((pulse_due.size() != 0) && (pulse_due[0] <= edge_number)) begin
        void'(pulse_due.pop_front());
        toggle = !toggle;
      end
      return;
    end
    if (enable_q && (roll < 3)) begin
      enable_d = 1'b0;
    end else if (!enable_q && ($urandom_range(49) == 0)) begin
      enable_d = 1'b1;
    end

    // Mirror OK drops and stops
    if (roll >= 9997) begin
      ok = 1'b0;
    end else if (!ok && ($urandom_range(7) == 0)) begin
      ok = 1'b1;
    end
    if ((roll >= 9970) && (roll < 9973)) begin
      mirror_stopped = !mirror_stopped;
      if (!mirror_stopped) begin
        next_cross = edge_number + 1;
      end
    end

    // A setting written mid-run
    if ((roll >= 9950) && (roll < 9960)) begin
      case ($urandom_range(
          6
      ))
        0: track_cfg.t_min = PERIOD_W'(mirror_period - $urandom_range(40));
        1: track_cfg.t_max = PERIOD_W'(mirror_period + $urandom_range(40) - 5);
        2: track_cfg.t_jump = PERIOD_W'($urandom_range(20));
        3: track_cfg.duty_tol = PERIOD_W'($urandom_range(20));
        4: track_cfg.blank = BLANK_W'($urandom_range(mirror_period / 2));
        5: track_cfg.edge_timeout = PERIOD_W'(mirror_period / 2 + $urandom_range(mirror_period));
        default: active_cfg.emit_window = WINDOW_W'($urandom_range(80));
      endcase
    end

    // Fire requests and the emission line
    fire_want = (!m_open || ($urandom_range(9) == 0)) && ($urandom_range(39) == 0);
    if (pulse_due.size() != 0) begin
      if (pulse_due[0] <= edge_number) begin
        void'(pulse_due.pop_front());
        toggle = !toggle;
      end
    end else if ($urandom_range(19999) == 0) begin
      toggle = !toggle;
    end
  endtask

  initial begin
    int scene_edges;
    bit in_reset;
    int reset_left;
    int scenes;
    bit saturate;

    // The saturation scene runs about 470 million edges, so it is asked for by +saturate
    saturate = $test$plusargs("saturate");
    scenes   = saturate ? SCENES + 1 : SCENES;

    model_reset();
    track_cfg = '0;
    active_cfg = '0;
    true_level = 1'b0;
    chatter_until = 0;
    scene_setup(0);

    // Reset, with the previous emission level following the line
    reset_left = 4;
    for (int scene = 0; scene < scenes; scene++) begin
      scene_edges = SCENE_EDGES_MIN + $urandom_range(SCENE_EDGES_MAX - SCENE_EDGES_MIN);
      @(negedge clk);
      if (scene != 0) begin
        scene_setup(scene);
        if (calm) begin
          scene_edges = 300 * mirror_period;
        end
        if ($urandom_range(3) == 0) begin
          reset_left = 1 + $urandom_range(2);
        end
      end
      if (scene == SCENES) begin
        saturate_setup();
        scene_edges = 7 * ((1 << (PERIOD_W - 1)) + 10);
        reset_left  = 0;
      end
      for (int step = 0; step < scene_edges; step++) begin
        if (step != 0) begin
          @(negedge clk);
        end
        in_reset = reset_left > 0;
        if (rst_n) begin
          check_registered();
        end
        rst_n = !in_reset;
        if (in_reset) begin
          reset_left--;
          enable_d = 1'b0;
        end
        mirror_step();
        events_step();
        if (in_reset) begin
          enable_q  = 1'b0;
          enable_d  = 1'b0;
          fire_want = 1'b0;
        end
        #(HALF_PERIOD / 2.0);
        model_predict();
        if (rst_n) begin
          check_comb();
          count_hits();
        end
        @(posedge clk);
        if (rst_n) begin
          model_update();
        end else begin
          model_reset();
          hits_reset++;
          pulse_due.delete();
        end
        m_level = toggle;
        edge_number++;
      end
    end

    $display("tb_kl_sc_tracker: %0d edges checked", checks);
    $display("  locks %0d, measured periods %0d, bad periods in Acquire %0d", hits_lock,
             hits_measure, hits_bad_acquire);
    $display("  fault causes range %0d jump %0d duty %0d stall %0d ok %0d unexpected %0d",
             hits_cause[0], hits_cause[1], hits_cause[2], hits_cause[3], hits_cause[4],
             hits_cause[5]);
    $display(
        "  stalls in Acquire %0d, OK low in Acquire %0d, clears %0d, disabled while Locked %0d",
        hits_stall_acquire, hits_ok_acquire, hits_clear, hits_disable_locked);
    $display("  fired %0d, expected %0d, missing %0d, unexpected %0d, closed by a strobe %0d",
             hits_fired, hits_expected, hits_missing, hits_unexpected, hits_close_by_fire);
    $display("  emissions at a closing edge %0d, edges at 255 good periods %0d, reset edges %0d",
             hits_emit_at_close, hits_good_max, hits_reset);
    $display("  mirror OK low at a rising edge that would lock %0d, saturated periods %0d",
             hits_ok_at_lock, hits_saturated);

    // Every case must have been reached, or the run proves little
    if ((hits_lock == 0) || (hits_bad_acquire == 0) || (hits_stall_acquire == 0) ||
        (hits_ok_acquire == 0) || (hits_clear == 0) || (hits_disable_locked == 0) ||
        (hits_expected == 0) || (hits_missing == 0) || (hits_unexpected == 0) ||
        (hits_close_by_fire == 0) || (hits_emit_at_close == 0) || (hits_good_max == 0) ||
        (hits_ok_at_lock == 0)) begin
      fail("a case of the plan was never reached");
    end
    if (saturate && (hits_saturated < 2)) begin
      fail("fewer than two saturated periods measured");
    end
    for (int cause = 0; cause < 6; cause++) begin
      if (hits_cause[cause] == 0) begin
        fail($sformatf("fault cause %0d never entered Fault", cause));
      end
    end

    if (errors == 0) begin
      $display("PASS tb_kl_sc_tracker");
    end else begin
      $fatal(1, "tb_kl_sc_tracker: FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
