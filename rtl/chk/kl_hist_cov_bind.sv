// Cover point binding of the accumulator lanes
bind kl_hist_lane kl_hist_cov u_hist_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_valid  (read_valid),
    .read_bank   (read_bank),
    .read_near   (read_near),
    .read_far    (read_far),
    .modify_valid(modify_valid),
    .modify_count(modify_count)
);
