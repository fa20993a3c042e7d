// Cover point binding of the ingest unit
bind kl_ingest kl_ingest_cov u_ingest_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .drop_valid (stat.drop_valid),
    .drop_reason(stat.drop_reason),
    .fifo_full  (fifo_full),
    .hot_set    (lane_hot_set),
    .dup_shot   (u_track.dup_shot_q),
    .id_error   (u_track.id_error_q),
    .compared   (u_track.compared),
    .is_skip    (u_track.is_skip),
    .shot_close (u_track.shot_close),
    .expired    (u_track.expired),
    .disabled   (u_track.disabled)
);
