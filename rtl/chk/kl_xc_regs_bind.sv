// Checker binds for the correlator's register file and interference monitor

bind kl_xc_regs kl_xc_regs_chk #(
    .LANES      (LANES),
    .TABLE_DEPTH(CODE_ENTRIES)
) u_xc_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel_i),
    .penable   (penable_i),
    .pwrite    (pwrite_i),
    .paddr     (paddr_i),
    .pwdata    (pwdata_i),
    .pstrb     (pstrb_i),
    .prdata    (prdata_o),
    .pready    (pready_o),
    .pslverr   (pslverr_o),
    .irq       (irq_o),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .irq_set   (irq_set),
    .stat_clear(stat_clear),
    .count_add ({stat.fwd, stat.early, stat.shot, mon.window_done, mon.flag_now}),
    .count     ({fwd_count_q, early_count_q, shot_count_q, window_count_q, flagged_count_q})
);

bind kl_xc_monitor kl_xc_mon_chk #(
    .LANES(LANES),
    .BINS (BINS)
) u_xc_mon_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .strobe       (shot.strobe_s2),
    .set          (shot.set_s2),
    .mon_en       (cfg.mon_en_q),
    .span         (cfg.span_q),
    .window       (cfg.mon_window),
    .k            (cfg.mon_k),
    .min          (cfg.mon_min),
    .valid        (sample.valid),
    .raw_time     (sample.raw_time),
    .count_a      (count_a),
    .count_b      (count_b),
    .total_a      (total_a),
    .total_b      (total_b),
    .window_open  (result.window_open),
    .window_done  (result.window_done),
    .flag_now     (result.flag_now),
    .undecided_now(result.undecided_now),
    .peak         (result.peak),
    .peak_bin     (result.peak_bin),
    .mean         (result.mean),
    .excess       (result.excess),
    .total_a_latch(result.total_a),
    .total_b_latch(result.total_b),
    .shots_a_latch(result.shots_a),
    .shots_b_latch(result.shots_b),
    .flag         (result.flag),
    .undecided    (result.undecided)
);
