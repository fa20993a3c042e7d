// Accumulator checker binding
bind kl_hist kl_hist_chk #(
    .LANES(LANES),
    .BINS (BINS)
) u_kl_hist_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .evt_valid    (evt.valid),
    .evt_bin      (evt.bin),
    .evt_bank     (evt.bank),
    .evt_ready    (evt.ready),
    .pipe_busy    (evt.pipe_busy),
    .init_done    (evt.init_done),
    .req_valid    ({bank1.req_valid, bank0.req_valid}),
    .req_lane     ({bank1.req_lane, bank0.req_lane}),
    .req_bank     ({bank1.req_bank, bank0.req_bank}),
    .req_word     ({bank1.req_word, bank0.req_word}),
    .rsp_valid    ({bank1.rsp_valid, bank0.rsp_valid}),
    .rsp_data     ({bank1.rsp_data, bank0.rsp_data}),
    .bin_saturated(bin_saturated)
);
