// Cover point binding of the correlator
bind kl_xcorr kl_xcorr_cov #(
    .LANES       (LANES),
    .CODE_ENTRIES(CODE_ENTRIES)
) u_xcorr_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .tdc_valid_i  (tdc_valid_i),
    .shot_strobe_i(shot_strobe_i),
    .evt_valid_o  (evt_valid_o),
    .code_delay_o (code_delay_o),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .fwd          (u_stat_if.fwd),
    .early        (u_stat_if.early),
    .good         (u_sample_if.good),
    .code_en_q    (u_cfg_if.code_en_q),
    .code_en_d    (u_cfg_if.code_en_d),
    .span_q       (u_cfg_if.span_q),
    .ctrl_write   (u_regs.ctrl_write),
    .seq_clear    (u_cfg_if.seq_clear),
    .table_we     (u_cfg_if.table_we),
    .table_waddr  (u_cfg_if.table_waddr),
    .seq_index    (u_cfg_if.seq_index),
    .sample_taken (u_monitor.pick),
    .window_done  (u_mon_if.window_done),
    .flag_now     (u_mon_if.flag_now),
    .stat_clear   (u_regs.stat_clear),
    .count_add    ({u_stat_if.fwd, u_stat_if.early, u_stat_if.shot, u_mon_if.window_done,
                    u_mon_if.flag_now}),
    .count        ({u_regs.fwd_count_q, u_regs.early_count_q, u_regs.shot_count_q,
                    u_regs.window_count_q, u_regs.flagged_count_q})
);
