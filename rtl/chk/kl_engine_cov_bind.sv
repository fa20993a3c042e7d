// Cover point binding of the pixel engines
bind kl_engine kl_engine_cov u_engine_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .coates_valid (u_pass1.coates_valid),
    .coates_cutoff(u_pass1.coates_cutoff),
    .cut          (u_pass1.cut_q),
    .list_insert  (u_pass2.u_list.in_valid),
    .list_valid   (u_pass2.u_list.valid)
);
