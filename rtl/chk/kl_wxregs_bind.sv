// Checker binds for the register file and the weather classifier

bind kl_regs kl_wxregs_chk #(
    .CHECK_APB    (1),
    .CHECK_WEATHER(0)
) u_wxregs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .enable       (ctrl.enable),
    .shadow       (ctrl.shadow),
    .cand0_valid  (1'b0),
    .cand0_pixel  ('0),
    .done0_valid  (1'b0),
    .cand1_valid  (1'b0),
    .cand1_pixel  ('0),
    .done1_valid  (1'b0),
    .frame_busy   (1'b0),
    .entry_valid  ('0),
    .entry_protect('0),
    .suppress     ('0),
    .pix_valid    (1'b0),
    .pix_ready    (1'b0),
    .pix_rec      ('0)
);

bind kl_weather kl_wxregs_chk #(
    .CHECK_APB    (0),
    .CHECK_WEATHER(1)
) u_wxregs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (1'b0),
    .penable      (1'b0),
    .pwrite       (1'b0),
    .paddr        ('0),
    .pwdata       ('0),
    .pstrb        ('0),
    .prdata       ('0),
    .pready       (1'b0),
    .pslverr      (1'b0),
    .irq          (1'b0),
    .enable       (1'b0),
    .shadow       ('0),
    .cand0_valid  (cand0.cand_valid),
    .cand0_pixel  (cand0.cand_pixel),
    .done0_valid  (cand0.done_valid),
    .cand1_valid  (cand1.cand_valid),
    .cand1_pixel  (cand1.cand_pixel),
    .done1_valid  (cand1.done_valid),
    .frame_busy   (frame_busy),
    .entry_valid  (entry_valid),
    .entry_protect(entry_protect),
    .suppress     (suppress),
    .pix_valid    (out_valid),
    .pix_ready    (pix.ready),
    .pix_rec      (out_rec)
);
