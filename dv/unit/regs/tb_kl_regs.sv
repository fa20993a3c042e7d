// Register file testbench, default and minimal builds
module tb_kl_regs;
  import kl_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic psel = 0, penable = 0, pwrite = 0;
  logic [11:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [3:0] pstrb = 0;
  logic [31:0] prdata[2];
  logic pready[2], pslverr[2], irq[2];

  kl_ctrl_if ctrl_if[2] ();
  kl_stat_if stat_if ();

  kl_regs #(.PILEUP_EN(1), .WEATHER_EN(1), .SNAPSHOT_EN(1)) u_full (
      .clk(clk), .rst_n(rst_n), .psel(psel), .penable(penable), .pwrite(pwrite), .paddr(paddr),
      .pwdata(pwdata), .pstrb(pstrb), .pprot(3'b0), .prdata(prdata[0]), .pready(pready[0]),
      .pslverr(pslverr[0]), .ctrl(ctrl_if[0]), .stat(stat_if), .irq(irq[0]));
  kl_regs #(.PILEUP_EN(0), .WEATHER_EN(0), .SNAPSHOT_EN(0)) u_min (
      .clk(clk), .rst_n(rst_n), .psel(psel), .penable(penable), .pwrite(pwrite), .paddr(paddr),
      .pwdata(pwdata), .pstrb(pstrb), .pprot(3'b0), .prdata(prdata[1]), .pready(pready[1]),
      .pslverr(pslverr[1]), .ctrl(ctrl_if[1]), .stat(stat_if), .irq(irq[1]));

  int failed = 0, passed = 0;
  function automatic void check(bit c, string what);
    if (c) passed++; else begin failed++; $error("FAILED: %s", what); end
  endfunction

  logic [31:0] rd[2];
  logic err[2];
  logic [31:0] bad_base_half[5] = '{32'h0, 32'h21, 32'h3F, 32'hFFFF_FFC0, 32'h0000_0061};

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    @(posedge clk);
    psel <= 1; penable <= 0; pwrite <= write; paddr <= addr; pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      check(pready[b] === 1'b1, $sformatf("pready in access %h", addr));
      rd[b] = prdata[b];
      err[b] = pslverr[b];
    end
    psel <= 0; penable <= 0;
  endtask

  task automatic rd_expect(logic [11:0] addr, logic [31:0] v0, logic [31:0] v1, bit e = 0);
    apb(0, addr, 0);
    check(rd[0] === v0 && err[0] === e, $sformatf("full read %h = %h err %0d, expect %h err %0d", addr, rd[0], err[0], v0, e));
    check(rd[1] === v1 && err[1] === e, $sformatf("min read %h = %h err %0d, expect %h err %0d", addr, rd[1], err[1], v1, e));
  endtask

  task automatic wr_expect(logic [11:0] addr, logic [31:0] data, bit e, logic [3:0] strb = 4'hF);
    apb(1, addr, data, strb);
    check(err[0] === e && err[1] === e, $sformatf("write %h <= %h err %0d/%0d expect %0d", addr, data, err[0], err[1], e));
  endtask

  task automatic idle_stat();
    stat_if.drop_valid <= '0; stat_if.hot_set <= 0; stat_if.missing_add <= 0; stat_if.dup_shot <= 0;
    stat_if.id_error <= 0; stat_if.frame_opened <= 0; stat_if.frame_dropped <= 0;
    stat_if.bin_saturated <= 0; stat_if.fog_suppressed <= 0; stat_if.rain_suppressed <= 0;
    stat_if.frame_done <= 0; stat_if.snap_done <= 0;
  endtask

  initial begin
    #200000; $error("watchdog"); $finish;
  end

  initial begin
    stat_if.drop_reason = '{default: DROP_PARITY};
    stat_if.frame_done_number = 0;
    idle_stat();
    ctrl_if[0].init_done = 1; ctrl_if[0].frame_open = 0; ctrl_if[0].processing = 1; ctrl_if[0].tokens = 9'd5;
    ctrl_if[1].init_done = 0; ctrl_if[1].frame_open = 1; ctrl_if[1].processing = 0; ctrl_if[1].tokens = 9'd8;
    repeat (3) @(posedge clk);
    check(pready[0] === 0 && pslverr[0] === 0 && prdata[0] === 0 && irq[0] === 0, "outputs low in reset");
    rst_n <= 1;
    @(posedge clk);
    #0.1 check(pready[0] === 1, "pready after the first edge out of reset");

    // Reset values
    rd_expect(REG_CTRL, 0, 0);
    rd_expect(REG_STATUS, 32'h55, 32'h82);
    rd_expect(REG_BUILD, 32'h08001007, 32'h08001000);
    rd_expect(REG_IRQ_STATUS, 0, 0);
    rd_expect(REG_IRQ_ENABLE, 0, 0);
    for (int a = 'h14; a <= 'h30; a += 4) rd_expect(a, 0, 0);
    rd_expect(REG_FRAME_CFG, 32'h02BC0040, 32'h02BC0040);
    rd_expect(REG_WINDOW, 32'h07FF0000, 32'h07FF0000);
    rd_expect(REG_HOT_CFG, 0, 0);
    rd_expect(REG_SHOT_CFG, 32'h00010004, 32'h00010004);
    rd_expect(REG_PILEUP_CFG, 8, 8);
    rd_expect(REG_TAPS, 32'h01030301, 32'h01030301);
    rd_expect(REG_FILTER, 32'hC0304003, 32'hC0304003);
    rd_expect(REG_MIN_HEIGHT, 32'h30, 32'h30);
    rd_expect(REG_NOISE_MIN, 32'h10, 32'h10);
    rd_expect(REG_CLASS_CFG, 32'hA0500C06, 32'hA0500C06);
    rd_expect(REG_WEATHER_CFG, 32'h0004014D, 32'h0004014D);
    rd_expect(REG_RANGE_CFG, 32'hFFF895E5, 32'hFFF895E5);
    rd_expect(REG_SNAP_CFG, 0, 0);
    rd_expect(REG_DETECT_CFG, 8, 8);
    check(ctrl_if[0].shadow == PARAM_RESET, "shadow reset equals PARAM_RESET");
    check(ctrl_if[1].shadow == PARAM_RESET, "shadow reset equals PARAM_RESET (minimal)");

    // Unmapped
    rd_expect(12'h034, 0, 0, 1);
    rd_expect(12'h03C, 0, 0, 1);
    rd_expect(12'h078, 0, 0, 1);
    rd_expect(12'h07C, 0, 0, 1);
    rd_expect(12'h0FC, 0, 0, 1);
    rd_expect(12'h114, 0, 0, 1);
    rd_expect(12'h11C, 0, 0, 1);
    rd_expect(12'h2F4, 0, 0, 1);
    rd_expect(12'h300, 0, 0, 1);
    rd_expect(12'hFFC, 0, 0, 1);
    rd_expect(12'h2F0, 0, 0, 0);
    rd_expect(12'h2F3, 0, 0, 0);
    wr_expect(12'h034, 1, 1);

    // RW registers, reserved bits read 0
    wr_expect(REG_FRAME_CFG, 32'hFFFF_0190, 0);
    rd_expect(REG_FRAME_CFG, 32'hFFFF0190, 32'hFFFF0190);
    check(ctrl_if[0].shadow.shots_per_frame == 400 && ctrl_if[0].shadow.listen_timeout == 16'hFFFF, "spf field");
    wr_expect(REG_FRAME_CFG, 32'h0000_0191, 1);
    wr_expect(REG_FRAME_CFG, 32'h0000_0000, 1);
    wr_expect(REG_FRAME_CFG, 32'h0001_0001, 0);
    rd_expect(REG_FRAME_CFG, 32'h00010001, 32'h00010001);
    wr_expect(REG_FRAME_CFG, 32'h0005_0005, 1, 4'h7);
    rd_expect(REG_FRAME_CFG, 32'h00010001, 32'h00010001);
    wr_expect(REG_WINDOW, 32'hFFFF_FFFF, 0);
    rd_expect(REG_WINDOW, 32'h07FF07FF, 32'h07FF07FF);
    wr_expect(REG_HOT_CFG, 32'hFFFF_1234, 0);
    rd_expect(REG_HOT_CFG, 32'h1234, 32'h1234);
    wr_expect(REG_SHOT_CFG, 32'hFFE0_FFAA, 1);
    wr_expect(REG_SHOT_CFG, 32'hFFF1_00AA, 1);
    wr_expect(REG_SHOT_CFG, 32'hFFE0_00AA, 1);
    wr_expect(REG_SHOT_CFG, 32'h0010_FFAA, 0);
    rd_expect(REG_SHOT_CFG, 32'h001000AA, 32'h001000AA);
    wr_expect(REG_PILEUP_CFG, 32'hABCD_EF01, 0);
    rd_expect(REG_PILEUP_CFG, 32'hEF01, 32'hEF01);
    wr_expect(REG_TAPS, 32'h0403_0201, 0);
    rd_expect(REG_TAPS, 32'h04030201, 32'h04030201);
    check(ctrl_if[0].shadow.taps[0] == 1 && ctrl_if[0].shadow.taps[3] == 4, "tap order");
    wr_expect(REG_FILTER, 32'hFFFF_FFFF, 0);
    rd_expect(REG_FILTER, 32'hFFFFFF0F, 32'hFFFFFF0F);
    wr_expect(REG_MIN_HEIGHT, 32'hFFFF_FFFF, 0);
    rd_expect(REG_MIN_HEIGHT, 32'hFFFFF, 32'hFFFFF);
    wr_expect(REG_NOISE_MIN, 32'hFFFF_FFFF, 0);
    rd_expect(REG_NOISE_MIN, 32'hFFFFF, 32'hFFFFF);
    wr_expect(REG_CLASS_CFG, 32'hFFFF_FFFF, 0);
    rd_expect(REG_CLASS_CFG, 32'hFFFF3F3F, 32'hFFFF3F3F);
    wr_expect(REG_WEATHER_CFG, 32'h0000_07FF, 1);
    wr_expect(REG_WEATHER_CFG, 32'h0011_07FF, 1);
    wr_expect(REG_WEATHER_CFG, 32'hFFF0_FFFF, 0);
    rd_expect(REG_WEATHER_CFG, 32'h001007FF, 32'h001007FF);
    wr_expect(REG_WEATHER_CFG, 32'h0001_0000, 0);
    rd_expect(REG_WEATHER_CFG, 32'h00010000, 32'h00010000);
    wr_expect(REG_RANGE_CFG, 32'h8000_1234, 0);
    rd_expect(REG_RANGE_CFG, 32'h80001234, 32'h80001234);
    check(ctrl_if[0].shadow.range_offset == -16'sd32768, "signed offset");
    wr_expect(REG_SNAP_CFG, 32'hFFFF_FFFF, 0);
    rd_expect(REG_SNAP_CFG, 32'h10F, 0);
    check(ctrl_if[0].shadow.snap_enable && ctrl_if[0].shadow.snap_pixel == 15 && !ctrl_if[1].shadow.snap_enable, "snap");
    wr_expect(REG_DETECT_CFG, 32'hFFFF_FFE0, 0);
    rd_expect(REG_DETECT_CFG, 32'h20, 32'h20);
    check(ctrl_if[0].shadow.base_half == 32 && ctrl_if[1].shadow.base_half == 32, "base_half 32");
    wr_expect(REG_DETECT_CFG, 32'h0000_0001, 0);
    rd_expect(REG_DETECT_CFG, 32'h1, 32'h1);
    foreach (bad_base_half[k]) wr_expect(REG_DETECT_CFG, bad_base_half[k], 1);
    wr_expect(REG_DETECT_CFG, 32'h0000_0011, 1, 4'h1);
    rd_expect(REG_DETECT_CFG, 32'h1, 32'h1);
    check(ctrl_if[0].shadow.base_half == 1 && ctrl_if[1].shadow.base_half == 1, "base_half kept");
    wr_expect(REG_DETECT_CFG, 32'h0000_0011, 0);
    rd_expect(REG_DETECT_CFG, 32'h11, 32'h11);

    // Read-only registers
    for (int a = 'h4; a <= 'h30; a += 4) if (a != 'hC && a != 'h10) wr_expect(a, 32'h1, 1);
    wr_expect(12'h100, 1, 1);
    wr_expect(12'h2F0, 1, 1);

    // CTRL and enable
    wr_expect(REG_CTRL, 32'hFFFF_FFFD, 0);
    #0.1 check(ctrl_if[0].enable === 1, "enable set");
    rd_expect(REG_CTRL, 1, 1);
    wr_expect(REG_CTRL, 32'h0, 0);
    #0.1 check(ctrl_if[0].enable === 0, "enable clear");

    // Counters
    @(posedge clk);
    stat_if.frame_opened <= 1; stat_if.frame_dropped <= 1; stat_if.dup_shot <= 1;
    stat_if.id_error <= 1; stat_if.fog_suppressed <= 1; stat_if.rain_suppressed <= 1;
    stat_if.missing_add <= 8'd3;
    for (int l = 0; l < LANES; l++) begin stat_if.drop_valid[l] <= 1; stat_if.drop_reason[l] <= kl_drop_e'(l % 5); end
    repeat (10) @(posedge clk);
    idle_stat();
    rd_expect(REG_FRAME_COUNT, 10, 10);
    rd_expect(REG_OVERRUN_COUNT, 10, 10);
    rd_expect(REG_MISSING_COUNT, 30, 30);
    rd_expect(REG_DUP_COUNT, 10, 10);
    rd_expect(REG_ID_ERROR_COUNT, 10, 10);
    rd_expect(REG_FOG_COUNT, 10, 0);
    rd_expect(REG_RAIN_COUNT, 10, 0);
    for (int l = 0; l < LANES; l++) for (int r = 0; r < 5; r++)
      rd_expect(12'h100 + 32 * l + 4 * r, (r == l % 5) ? 10 : 0, (r == l % 5) ? 10 : 0);
    rd_expect(REG_IRQ_STATUS, 32'h16, 32'h16);  // overrun, parity, shot id

    // W1C: set wins over clear in the same cycle
    fork
      wr_expect(REG_IRQ_STATUS, 32'h7F, 0);
      begin repeat (2) @(posedge clk); stat_if.frame_done <= 1; stat_if.frame_done_number <= 16'hBEEF; @(posedge clk); stat_if.frame_done <= 0; end
    join
    rd_expect(REG_IRQ_STATUS, 32'h1, 32'h1);
    rd_expect(REG_LAST_FRAME, 32'hBEEF, 32'hBEEF);
    check(irq[0] === 0, "irq off while disabled");
    wr_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 0);
    rd_expect(REG_IRQ_ENABLE, 32'h7F, 32'h7F);
    check(irq[0] === 1 && irq[1] === 1, "irq level");
    wr_expect(REG_IRQ_STATUS, 32'h1, 0);
    #0.1 check(irq[0] === 0, "irq cleared");

    // STAT_CLEAR against an increment in the same cycle
    fork
      wr_expect(REG_CTRL, 32'h2, 0);
      begin repeat (2) @(posedge clk); stat_if.frame_opened <= 1; stat_if.drop_valid <= '1; @(posedge clk); idle_stat(); end
    join
    rd_expect(REG_FRAME_COUNT, 0, 0);
    rd_expect(REG_DROP_BASE, 0, 0);
    rd_expect(REG_CTRL, 0, 0);

    // Saturation at 4,095 and its interrupt
    wr_expect(REG_IRQ_STATUS, 32'h7F, 0);
    @(posedge clk);
    stat_if.dup_shot <= 1;
    repeat (4094) @(posedge clk);
    idle_stat();
    rd_expect(REG_DUP_COUNT, 4094, 4094);
    rd_expect(REG_IRQ_STATUS, 32'h10, 32'h10);
    @(posedge clk); stat_if.dup_shot <= 1; @(posedge clk); idle_stat();
    rd_expect(REG_IRQ_STATUS, 32'h30, 32'h30);
    rd_expect(REG_DUP_COUNT, 4095, 4095);
    wr_expect(REG_IRQ_STATUS, 32'h7F, 0);
    @(posedge clk); stat_if.dup_shot <= 1; repeat (5) @(posedge clk); idle_stat();
    rd_expect(REG_DUP_COUNT, 4095, 4095);
    @(posedge clk); stat_if.missing_add <= 8'd255; repeat (17) @(posedge clk); idle_stat();
    rd_expect(REG_MISSING_COUNT, 4095, 4095);
    rd_expect(REG_IRQ_STATUS, 32'h30, 32'h30);
    wr_expect(REG_IRQ_STATUS, 32'h7F, 0);
    @(posedge clk); stat_if.bin_saturated <= 1; stat_if.hot_set <= 1; stat_if.snap_done <= 1; @(posedge clk); idle_stat();
    rd_expect(REG_IRQ_STATUS, 32'h68, 32'h28);

    $display("tb_kl_regs: %0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
