// Cover point bindings of the record formatter and the snapshot port
bind kl_record kl_record_cov u_record_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_full (fifo_full),
    .rec_tvalid(rec_tvalid),
    .rec_tready(rec_tready)
);

bind kl_snapshot kl_snap_cov u_snap_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .first_word(first_word),
    .busy      (busy_q)
);
