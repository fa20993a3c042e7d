// Checker of the ingest unit
bind kl_ingest kl_ingest_chk u_ingest_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tdc_valid  (tdc_valid),
    .push       (lane_push),
    .fifo_full  (fifo_full),
    .fifo_valid (fifo_valid),
    .fifo_pop   (fifo_pop),
    .drop_valid (stat.drop_valid),
    .drop_reason(stat.drop_reason),
    .drop_count (frame.close_drops),
    .open       (frame.open),
    .close      (frame.close),
    .frame_open (frame.frame_open),
    .span       (u_track.span_q),
    .close_span (frame.close_span)
);
