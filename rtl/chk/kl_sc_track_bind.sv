// Checkers of the mirror phase tracker and the emission monitor
bind kl_sc_tracker kl_sc_track_chk u_track_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ok_i          (ok_i),
    .enable_d      (cfg.enable_d),
    .fault_clear   (cfg.fault_clear),
    .lock_periods  (cfg.track.lock_periods),
    .load          (cfg.load),
    .unexpected    (slot.unexpected),
    .state_q       (track.state_q),
    .state_d       (track.state_d),
    .rise          (track.rise),
    .period_count_q(track.period_count_q),
    .good_count_q  (track.good_count_q),
    .cause_q       (track.cause_q),
    .arm_q         (track.arm_q),
    .fault_enter   (track.fault_enter),
    .lock_enter    (track.lock_enter),
    .period_run_q  (period_run_q),
    .period_full_q (period_full_q)
);

bind kl_sc_emit kl_sc_emit_chk u_emit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .toggle_i       (toggle_i),
    .emit_window    (cfg.active.emit_window),
    .state_q        (track.state_q),
    .state_d        (track.state_d),
    .fired          (slot.fired),
    .unexpected     (slot.unexpected),
    .emission       (stat.emission),
    .missing        (stat.missing),
    .stat_unexpected(stat.unexpected)
);
