// kl_xcorr's netlist from unknown state: outputs low in reset and known from the first edge after it
module kl_gl_xcorr_xstart_tb;
  import kl_xc_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam realtime ClockDelay = 0.5ns;
  localparam int ResetCycles = 16;
  localparam int IdleCycles = 200;
  localparam int CheckCycles = 8000;
  localparam int ShotPeriod = 60;
  localparam int WindowShots = 4;
  localparam int SpanLog2 = 8;
  localparam real EventRate = 0.1;
  localparam real ParityErrorRate = 0.02;

  // Monitor latches of the interface specification
  localparam logic [11:0] MonPeak = 12'h020;
  localparam logic [11:0] MonMean = 12'h024;
  localparam logic [11:0] MonTotalA = 12'h028;
  localparam logic [11:0] MonTotalB = 12'h02c;
  localparam logic [11:0] MonShots = 12'h030;
  localparam logic [11:0] UnmappedAddress = 12'h200;

  logic                        clk;
  logic                        clk_netlist;
  logic                        rst_n;
  logic [        XC_LANES-1:0] tdc_valid;
  logic [XC_LANES*XC_TS_W-1:0] tdc_time;
  logic [        XC_LANES-1:0] tdc_parity;
  logic                        strobe_in;
  logic [         XC_ID_W-1:0] id_in;
  logic [        XC_LANES-1:0] evt_valid;
  logic [XC_LANES*XC_TS_W-1:0] evt_time;
  logic [        XC_LANES-1:0] evt_parity;
  logic                        strobe_out;
  logic [         XC_ID_W-1:0] id_out;
  logic [         DELAY_W-1:0] code_delay;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [       XC_ADDR_W-1:0] paddr;
  logic [       XC_DATA_W-1:0] pwdata;
  logic [                 3:0] pstrb;
  logic [       XC_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // The cells have no delays, so the netlist runs half a phase behind the testbench
  assign #(ClockDelay) clk_netlist = clk;

  kl_xcorr_netlist u_netlist (
      .clk          (clk_netlist),
      .rst_n        (rst_n),
      .tdc_valid_i  (tdc_valid),
      .tdc_time_i   (tdc_time),
      .tdc_parity_i (tdc_parity),
      .shot_strobe_i(strobe_in),
      .shot_id_i    (id_in),
      .evt_valid_o  (evt_valid),
      .evt_time_o   (evt_time),
      .evt_parity_o (evt_parity),
      .shot_strobe_o(strobe_out),
      .shot_id_o    (id_out),
      .code_delay_o (code_delay),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (3'b000),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );

  // Cycle n is the n-th rising edge with rst_n high, counted from 0; reset edges count apart
  int cycle = -1;
  int reset_edges = 0;
  int errors = 0;
  int unsigned seed = 1;

  always @(posedge clk) begin
    if (rst_n === 1'b1) cycle++;
    else reset_edges++;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic void check_known(string name, logic [XC_LANES*XC_TS_W-1:0] value);
    if ($isunknown(value)) fail($sformatf("%s is %0h at cycle %0d", name, value, cycle));
  endfunction

  // Half a cycle after each edge, when the netlist has settled: every output low from the second
  // reset edge on, and known from the first edge after reset
  int strobes_out = 0;
  int events_out = 0;
  int irq_cycles = 0;
  int slverr_count = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b0 && reset_edges >= 2) begin
      if ({evt_valid, evt_time, evt_parity, strobe_out, id_out, code_delay, prdata, pready, pslverr,
           irq} !== '0) begin
        fail($sformatf("an output is not low after %0d reset edges", reset_edges));
      end
    end
    if (rst_n === 1'b1 && cycle >= 0 && cycle < CheckCycles) begin
      check_known("evt_valid_o", evt_valid);
      check_known("shot_strobe_o", strobe_out);
      check_known("pready_o", pready);
      check_known("pslverr_o", pslverr);
      check_known("irq_o", irq);
      check_known("code_delay_o", code_delay);
      check_known("shot_id_o", id_out);
      check_known("evt_time_o", evt_time);
      check_known("evt_parity_o", evt_parity);
      check_known("prdata_o", prdata);
      if (strobe_out === 1'b1) strobes_out++;
      if (irq === 1'b1) irq_cycles++;
      for (int lane = 0; lane < XC_LANES; lane++) events_out += evt_valid[lane] === 1'b1;
    end
  end

  // APB master; the response is sampled at the edge that ends the access phase
  task automatic apb_access(bit write, logic [11:0] address, logic [31:0] data);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : '0;
    pstrb   <= write ? 4'hf : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (pready !== 1'b1) fail($sformatf("APB access to %03h has no pready_o at cycle %0d", address, cycle));
    if (pslverr === 1'b1) slverr_count++;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    pstrb   <= 4'h0;
  endtask

  // Setup, then reads and writes for the rest of the run
  task automatic run_registers();
    logic [11:0] readable[] = '{
        XC_CTRL,
        XC_STATUS,
        XC_IRQ_STATUS,
        XC_IRQ_ENABLE,
        XC_MON_CFG,
        XC_SHOT_COUNT,
        XC_MON_COUNT,
        MonPeak,
        MonMean,
        MonTotalA,
        MonTotalB,
        MonShots,
        XC_FWD_BASE + 12'(4 * 3),
        XC_EARLY_BASE + 12'(4 * 12),
        XC_TABLE_BASE + 12'(4 * 77),
        UnmappedAddress
    };
    logic [31:0] ctrl = '0;

    while (cycle < IdleCycles) @(negedge clk);
    for (int entry = 0; entry < CODE_ENTRIES; entry++) begin
      apb_access(1'b1, 12'(XC_TABLE_BASE + 4 * entry), 32'($urandom_range((1 << DELAY_W) - 1)));
    end
    apb_access(1'b1, XC_MON_CFG, {4'h0, 12'd4, 8'h20, 8'(WindowShots)});
    apb_access(1'b1, XC_IRQ_ENABLE, 32'h1f);
    ctrl[CTRL_CODE_EN] = 1'b1;
    ctrl[CTRL_MON_EN] = 1'b1;
    ctrl[CTRL_SPAN_LO+:4] = 4'(SpanLog2);
    apb_access(1'b1, XC_CTRL, ctrl);

    forever begin
      int choice = $urandom_range(99);
      repeat ($urandom_range(30)) @(negedge clk);
      if (choice < 80) apb_access(1'b0, readable[$urandom_range(readable.size() - 1)], '0);
      else if (choice < 88) apb_access(1'b1, XC_STATUS, 32'h1);
      else apb_access(1'b1, XC_IRQ_STATUS, 32'h1f);
    end
  endtask

  // Strobes and events on every lane once the setup is done, idle inputs before
  task automatic run_lanes();
    logic [XC_ID_W-1:0] id = '0;
    int next_shot = 0;
    while (cycle < IdleCycles + 2 * CODE_ENTRIES + 8) @(negedge clk);
    forever begin
      @(negedge clk);
      strobe_in <= 1'b0;
      if (next_shot <= 0) begin
        strobe_in <= 1'b1;
        id_in     <= id;
        id = id + 1'b1;
        next_shot = ShotPeriod;
      end
      next_shot--;
      for (int lane = 0; lane < XC_LANES; lane++) begin
        logic [XC_TS_W-1:0] stamp = XC_TS_W'($urandom);
        bit event_now = $urandom_range(999) < int'(EventRate * 1000.0);
        bit bad_parity = $urandom_range(999) < int'(ParityErrorRate * 1000.0);
        tdc_valid[lane] <= event_now;
        tdc_time[lane*XC_TS_W+:XC_TS_W] <= event_now ? stamp : '0;
        tdc_parity[lane] <= event_now && ((^stamp) ^ bad_parity);
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n      = 1'b0;
    tdc_valid  = '0;
    tdc_time   = '0;
    tdc_parity = '0;
    strobe_in  = 1'b0;
    id_in      = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_registers();
      run_lanes();
    join_none

    wait (cycle == CheckCycles);
    @(negedge clk);

    // The check means something only when the traffic reached every output
    if (strobes_out < 50 || events_out < 1000) begin
      fail($sformatf("only %0d strobes and %0d events out in %0d cycles", strobes_out, events_out,
                     CheckCycles));
    end
    if (slverr_count < 1 || irq_cycles < 1) begin
      fail($sformatf("pslverr_o high %0d times, irq_o high %0d cycles", slverr_count, irq_cycles));
    end
    $display("kl_gl_xcorr_xstart_tb: reset %0d cycles, %0d cycles checked, %0d idle", ResetCycles,
             CheckCycles, IdleCycles);
    $display("kl_gl_xcorr_xstart_tb: %0d strobes, %0d events out, %0d APB errors, irq_o high %0d cycles",
             strobes_out, events_out, slverr_count, irq_cycles);
    if (errors == 0) $display("kl_gl_xcorr_xstart_tb: PASS");
    else $display("kl_gl_xcorr_xstart_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
