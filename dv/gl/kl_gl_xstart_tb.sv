// Netlist from unknown state: every control output must be known from the first edge after reset
module kl_gl_xstart_tb;
  import kl_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam realtime ClockDelay = 0.5ns;
  localparam int ResetCycles = 16;
  localparam int CheckCycles = 40000;
  localparam int FrameShots = 4;
  localparam int ShotPeriod = 150;
  localparam int ListenTimeout = 140;
  localparam int SnapPixel = 5;
  localparam int HotLimit = 60;
  localparam real EventRate = 0.04;
  localparam real ParityErrorRate = 0.01;
  localparam logic [11:0] UnmappedAddress = 12'h200;

  logic                  clk;
  logic                  clk_netlist;
  logic                  rst_n;
  logic [     LANES-1:0] tdc_valid;
  logic [LANES*TS_W-1:0] tdc_time;
  logic [     LANES-1:0] tdc_parity;
  logic                  shot_strobe;
  logic [ SHOT_ID_W-1:0] shot_id;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          11:0] paddr;
  logic [          31:0] pwdata;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  rec_tvalid;
  logic                  rec_tready;
  logic [          63:0] rec_tdata;
  logic                  rec_tlast;
  logic                  snap_tvalid;
  logic                  snap_tready;
  logic [          63:0] snap_tdata;
  logic                  snap_tlast;
  logic                  irq;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // The cells have no delays, so the netlist runs half a phase behind the testbench
  assign #(ClockDelay) clk_netlist = clk;

  kl_top_netlist u_netlist (
      .clk          (clk_netlist),
      .rst_n        (rst_n),
      .tdc_valid_i  (tdc_valid),
      .tdc_time_i   (tdc_time),
      .tdc_parity_i (tdc_parity),
      .shot_strobe_i(shot_strobe),
      .shot_id_i    (shot_id),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pwrite ? 4'hf : 4'h0),
      .pprot_i      (3'b000),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .rec_tvalid_o (rec_tvalid),
      .rec_tready_i (rec_tready),
      .rec_tdata_o  (rec_tdata),
      .rec_tlast_o  (rec_tlast),
      .snap_tvalid_o(snap_tvalid),
      .snap_tready_i(snap_tready),
      .snap_tdata_o (snap_tdata),
      .snap_tlast_o (snap_tlast),
      .irq_o        (irq)
  );

  // Cycle n is the n-th rising edge with rst_n high, counted from 0
  int cycle = -1;
  int errors = 0;
  bit enabled = 0;
  int unsigned seed = 1;

  always @(posedge clk) begin
    if (rst_n === 1'b1) cycle++;
  end

  // Known-value check, half a cycle after each edge, when the netlist has settled
  int rec_beats = 0;
  int rec_records = 0;
  int snap_beats = 0;
  int snap_lasts = 0;
  int irq_cycles = 0;
  int slverr_count = 0;

  function automatic void check_known(string name, logic value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $error("%s is %b at cycle %0d", name, value, cycle);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b1 && cycle >= 0 && cycle < CheckCycles) begin
      check_known("rec_tvalid_o", rec_tvalid);
      check_known("rec_tlast_o", rec_tlast);
      check_known("snap_tvalid_o", snap_tvalid);
      check_known("snap_tlast_o", snap_tlast);
      check_known("pready_o", pready);
      check_known("pslverr_o", pslverr);
      check_known("irq_o", irq);
    end
  end

  // Beats taken, seen at the testbench's edge, just before the netlist's. Data must be known
  // with its valid too.
  always @(posedge clk) begin
    if (rst_n === 1'b1 && cycle >= 0 && cycle < CheckCycles) begin
      if (rec_tvalid === 1'b1 && $isunknown(rec_tdata)) begin
        errors++;
        if (errors <= 20) $error("rec_tdata_o is %h with rec_tvalid_o at cycle %0d", rec_tdata, cycle);
      end
      if (snap_tvalid === 1'b1 && $isunknown(snap_tdata)) begin
        errors++;
        if (errors <= 20) begin
          $error("snap_tdata_o is %h with snap_tvalid_o at cycle %0d", snap_tdata, cycle);
        end
      end
      if (rec_tvalid === 1'b1 && rec_tready === 1'b1) begin
        rec_beats++;
        if (rec_tlast === 1'b1) rec_records++;
      end
      if (snap_tvalid === 1'b1 && snap_tready === 1'b1) begin
        snap_beats++;
        if (snap_tlast === 1'b1) snap_lasts++;
      end
      if (irq === 1'b1) irq_cycles++;
    end
  end

  // Sinks with random backpressure
  always @(negedge clk) begin
    rec_tready  <= rst_n === 1'b1 && $urandom_range(99) < 70;
    snap_tready <= rst_n === 1'b1 && $urandom_range(99) < 70;
  end

  // APB master; the response is sampled at the edge that ends the access phase
  task automatic apb_access(bit write, logic [11:0] address, logic [31:0] data,
                            output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : '0;
    @(negedge clk);
    penable <= 1'b1;
    for (int waits = 0; waits < 4; waits++) begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    if (pready !== 1'b1) begin
      errors++;
      $error("APB access to %03h has no pready_o at cycle %0d", address, cycle);
    end
    rdata  = prdata;
    slverr = pslverr;
    if (!write && slverr === 1'b0 && $isunknown(rdata)) begin
      errors++;
      $error("prdata_o is %h reading %03h at cycle %0d", rdata, address, cycle);
    end
    if (slverr === 1'b1) slverr_count++;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic apb_write(logic [11:0] address, logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(1'b1, address, data, rdata, slverr);
  endtask

  task automatic apb_read(logic [11:0] address, output logic [31:0] rdata);
    logic slverr;
    apb_access(1'b0, address, '0, rdata, slverr);
  endtask

  // Register traffic for the whole run
  task automatic run_registers();
    logic [11:0] readable[] = '{
        REG_CTRL,
        REG_STATUS,
        REG_BUILD,
        REG_IRQ_STATUS,
        REG_FRAME_COUNT,
        REG_OVERRUN_COUNT,
        REG_MISSING_COUNT,
        REG_LAST_FRAME,
        REG_FRAME_CFG,
        REG_SNAP_CFG,
        REG_DROP_BASE + 12'(4 * DROP_PARITY),
        REG_DROP_BASE + 12'(REG_DROP_LANE_STRIDE * 7 + 4 * DROP_WINDOW),
        UnmappedAddress
    };
    logic [31:0] data;

    // The first access starts at the first edge out of reset
    apb_read(REG_STATUS, data);
    for (int poll = 0; poll < 2000 && data[0] !== 1'b1; poll++) apb_read(REG_STATUS, data);

    apb_write(REG_FRAME_CFG, {16'(ListenTimeout), 16'(FrameShots)});
    apb_write(REG_HOT_CFG, 32'(HotLimit));
    apb_write(REG_SNAP_CFG, 32'h100 | 32'(SnapPixel));
    apb_write(REG_IRQ_ENABLE, 32'h7f);
    apb_write(REG_CTRL, 32'h1);
    enabled = 1;

    // Reads, an illegal write, interrupt clears and a statistics clear
    forever begin
      int choice = $urandom_range(99);
      repeat ($urandom_range(40)) @(negedge clk);
      if (choice < 80) begin
        apb_read(readable[$urandom_range(readable.size() - 1)], data);
      end else if (choice < 88) begin
        apb_write(REG_STATUS, 32'h1);
      end else if (choice < 96) begin
        apb_write(REG_IRQ_STATUS, 32'h7f);
      end else begin
        apb_write(REG_CTRL, 32'h3);
      end
    end
  endtask

  // Shots with an occasional skip and repeat, and events with parity errors on every lane
  task automatic run_lanes();
    logic [SHOT_ID_W-1:0] id = '0;
    int next_shot = 0;
    forever begin
      @(negedge clk);
      shot_strobe <= 1'b0;
      if (enabled && next_shot <= 0) begin
        int choice = $urandom_range(99);
        id = id + ((choice < 5) ? 8'd2 : (choice < 8) ? 8'd0 : 8'd1);
        shot_strobe <= 1'b1;
        shot_id     <= id;
        next_shot = ShotPeriod;
      end
      next_shot--;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [TS_W-1:0] stamp = TS_W'($urandom_range(BINS * 8 - 1));
        bit event_now = $urandom_range(9999) < int'(EventRate * 10000.0);
        bit bad_parity = $urandom_range(9999) < int'(ParityErrorRate * 10000.0);
        tdc_valid[lane] <= event_now;
        tdc_time[lane*TS_W+:TS_W] <= stamp;
        tdc_parity[lane] <= (^stamp) ^ bad_parity;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n       = 1'b0;
    tdc_valid   = '0;
    tdc_time    = '0;
    tdc_parity  = '0;
    shot_strobe = 1'b0;
    shot_id     = '0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    rec_tready  = 1'b0;
    snap_tready = 1'b0;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_registers();
      run_lanes();
    join_none

    wait (cycle == CheckCycles);
    @(negedge clk);

    // The check means something only when the traffic reached every output
    if (rec_records < LANES) begin
      errors++;
      $error("only %0d records in %0d cycles", rec_records, CheckCycles);
    end
    if (snap_lasts < 1) begin
      errors++;
      $error("no snapshot in %0d cycles", CheckCycles);
    end
    if (slverr_count < 1 || irq_cycles < 1) begin
      errors++;
      $error("pslverr_o high %0d times, irq_o high %0d cycles", slverr_count, irq_cycles);
    end
    $display("kl_gl_xstart_tb: reset %0d cycles, %0d cycles checked, %0d record beats (%0d records),",
             ResetCycles, CheckCycles, rec_beats, rec_records);
    $display("kl_gl_xstart_tb: %0d snapshot beats (%0d snapshots), %0d APB errors, irq_o high %0d cycles",
             snap_beats, snap_lasts, slverr_count, irq_cycles);
    if (errors == 0) $display("kl_gl_xstart_tb: PASS");
    else $display("kl_gl_xstart_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
