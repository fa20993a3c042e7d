// Pixel engine checker binding
bind kl_engine kl_engine_chk #(
    .ENGINE(ENGINE)
) u_kl_engine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .proc_active     (proc.active),
    .job_valid       (job.valid),
    .job_ready       (job.ready),
    .job_pixel       (job.pixel),
    .job_bank        (job.bank),
    .job_last        (job.last),
    .job_read_done   (job.read_done),
    .bank_req_valid  (bank.req_valid),
    .bank_req_lane   (bank.req_lane),
    .bank_req_bank   (bank.req_bank),
    .pass_valid      (u_pass_if.valid),
    .pass_ready      (u_pass_if.ready),
    .pass_buffer     (u_pass_if.buffer),
    .pass_pixel      (u_pass_if.pixel),
    .pass_last       (u_pass_if.last),
    .pass_floor_level(u_pass_if.floor_level),
    .pass_noise      (u_pass_if.noise),
    .pass_threshold  (u_pass_if.threshold),
    .pass_info       (u_pass_if.info),
    .release_valid   (u_pass_if.release_valid),
    .release_buffer  (u_pass_if.release_buffer),
    .wr_en           (p1_wr_en),
    .wr_buffer       (p1_wr_buffer),
    .rd_en           (u_pass_if.rd_en),
    .rd_buffer       (u_pass_if.rd_buffer)
);
