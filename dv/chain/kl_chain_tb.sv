// Chained testbench: the correlator in front of the histogramming core, on one plant
module kl_chain_tb #(
    parameter int TOP_EN = 1
);
  import kl_pkg::*;
  import kl_tb_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam int ResetEdges = 8;
  localparam int ShotPeriod = 833;
  localparam int SpanLog2 = 8;
  localparam int SpanNs = 1 << SpanLog2;
  localparam int TdcLatency = 1;
  localparam int XcLatency = 3;
  localparam int ListenTimeout = (BINS + SpanNs + 2) / 3 + TdcLatency + XcLatency;
  localparam int FrameShots = 64;
  // PROM_K of 8.0 instead of 3.0 for coded operation. A de-hopped interferer leaves chance clusters
  // whose prominence reaches about 8 times the gain-scaled noise in the late, corrected bins, while
  // the scenes' hard targets stand above 70 times it.
  localparam int ChainPromK = 8 * 16;
  localparam int ProcessTarget = 34000;
  localparam int DrainAllowance = 3 * ProcessTarget;
  localparam int QuietEdges = 2000;
  localparam logic [31:0] XcIrqMask = 32'hf;

  // Clock, resets and edge count
  logic            clk;
  logic            rst_n;
  logic            xc_rst_n;
  longint unsigned edge_count;
  longint unsigned edge_limit = 64'd200_000;

  initial begin
    clk = 1'b0;
    edge_count = 0;
  end

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // TDC and laser at the correlator
  logic [     LANES-1:0] tdc_valid;
  logic [LANES*TS_W-1:0] tdc_time;
  logic [     LANES-1:0] tdc_parity;
  logic                  shot_strobe;
  logic [ SHOT_ID_W-1:0] shot_id;

  // Correlator to core
  logic [     LANES-1:0] evt_valid;
  logic [LANES*TS_W-1:0] evt_time;
  logic [     LANES-1:0] evt_parity;
  logic                  xc_strobe;
  logic [ SHOT_ID_W-1:0] xc_id;
  logic [           9:0] code_delay;
  logic                  xc_irq;
  logic                  irq;

  kl_tb_apb_if apb_bus (.clk(clk));
  kl_tb_apb_if xc_bus (.clk(clk));
  kl_tb_axis_if rec_bus (.clk(clk));
  kl_tb_axis_if snap_bus (.clk(clk));

  assign apb_bus.rst_n = rst_n;
  assign xc_bus.rst_n = xc_rst_n;
  assign rec_bus.rst_n = rst_n;
  assign snap_bus.rst_n = rst_n;
  assign apb_bus.edge_count = edge_count;
  assign xc_bus.edge_count = edge_count;
  assign rec_bus.edge_count = edge_count;
  assign snap_bus.edge_count = edge_count;

  // Design
  kl_xcorr u_xcorr (
      .clk          (clk),
      .rst_n        (xc_rst_n),
      .tdc_valid_i  (tdc_valid),
      .tdc_time_i   (tdc_time),
      .tdc_parity_i (tdc_parity),
      .shot_strobe_i(shot_strobe),
      .shot_id_i    (shot_id),
      .evt_valid_o  (evt_valid),
      .evt_time_o   (evt_time),
      .evt_parity_o (evt_parity),
      .shot_strobe_o(xc_strobe),
      .shot_id_o    (xc_id),
      .code_delay_o (code_delay),
      .psel_i       (xc_bus.psel),
      .penable_i    (xc_bus.penable),
      .pwrite_i     (xc_bus.pwrite),
      .paddr_i      (xc_bus.paddr),
      .pwdata_i     (xc_bus.pwdata),
      .pstrb_i      (xc_bus.pstrb),
      .pprot_i      (xc_bus.pprot),
      .prdata_o     (xc_bus.prdata),
      .pready_o     (xc_bus.pready),
      .pslverr_o    (xc_bus.pslverr),
      .irq_o        (xc_irq)
  );

  if (TOP_EN != 0) begin : g_top
    function automatic bit drains_done();
      return u_dut.u_hist_mon.drains_complete();
    endfunction

    kl_top u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .tdc_valid_i  (evt_valid),
        .tdc_time_i   (evt_time),
        .tdc_parity_i (evt_parity),
        .shot_strobe_i(xc_strobe),
        .shot_id_i    (xc_id),
        .psel_i       (apb_bus.psel),
        .penable_i    (apb_bus.penable),
        .pwrite_i     (apb_bus.pwrite),
        .paddr_i      (apb_bus.paddr),
        .pwdata_i     (apb_bus.pwdata),
        .pstrb_i      (apb_bus.pstrb),
        .pprot_i      (apb_bus.pprot),
        .prdata_o     (apb_bus.prdata),
        .pready_o     (apb_bus.pready),
        .pslverr_o    (apb_bus.pslverr),
        .rec_tvalid_o (rec_bus.tvalid),
        .rec_tready_i (rec_bus.tready),
        .rec_tdata_o  (rec_bus.tdata),
        .rec_tlast_o  (rec_bus.tlast),
        .snap_tvalid_o(snap_bus.tvalid),
        .snap_tready_i(snap_bus.tready),
        .snap_tdata_o (snap_bus.tdata),
        .snap_tlast_o (snap_bus.tlast),
        .irq_o        (irq)
    );
  end else begin : g_top
    function automatic bit drains_done();
      return 1'b1;
    endfunction

    assign apb_bus.prdata = '0;
    assign apb_bus.pready = 1'b1;
    assign apb_bus.pslverr = 1'b0;
    assign rec_bus.tvalid = 1'b0;
    assign rec_bus.tdata = '0;
    assign rec_bus.tlast = 1'b0;
    assign snap_bus.tvalid = 1'b0;
    assign snap_bus.tdata = '0;
    assign snap_bus.tlast = 1'b0;
    assign irq = 1'b0;
  end

  bind kl_top kl_hist_mon u_hist_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .edge_index(kl_chain_tb.edge_count),
      .bank0     (u_bank0_if),
      .bank1     (u_bank1_if)
  );

  // Models
  kl_rng                  rng;
  kl_coded_stimulus       stim;
  kl_frame_tracker        tracker;
  kl_apb_master           apb;
  kl_xc_apb_master        xapb;
  kl_record_checker       rec_check;
  kl_snap_checker         snap_check;
  kl_axis_sink            rec_sink;
  kl_axis_sink            snap_sink;

  string                  test_name = "smoke";
  int unsigned            seed = 1;
  int                     scene_fd = 0;
  int                     rec_fd = 0;
  int                     snap_fd = 0;
  longint unsigned        next_shot_edge = 0;
  logic             [7:0] next_id = '0;
  int                     next_frame = 0;
  bit                     coding = 1;
  int                     spad_count = 16;
  bit                     log_events = 1;
  int                     code_table[CODE_TABLE_ENTRIES];

  // Correlator inputs taken since its last reset
  int unsigned            xc_events_in[LANES] = '{default: 0};
  int unsigned            xc_strobes_in = 0;

  // Correlator outputs at the core's inputs, logged at the edge at which the core samples them
  task automatic log_outputs(longint unsigned edge_index);
    if ($isunknown({evt_valid, xc_strobe, code_delay})) begin
      report_error($sformatf("correlator valid, strobe or code output unknown at edge %0d",
                             edge_index));
      return;
    end
    if (xc_strobe) begin
      if ($isunknown(xc_id)) report_error($sformatf("shot ID unknown at edge %0d", edge_index));
      $fwrite(scene_fd, "xstrobe %0d %0d\n", edge_index, xc_id);
      if (TOP_EN != 0) tracker.strobe(edge_index, xc_id);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (!evt_valid[lane] || !log_events) continue;
      if ($isunknown({evt_time[lane*TS_W+:TS_W], evt_parity[lane]})) begin
        report_error($sformatf("lane %0d event unknown at edge %0d", lane, edge_index));
      end
      $fwrite(scene_fd, "xout %0d %0d %0d %0d\n", edge_index, lane, evt_time[lane*TS_W+:TS_W],
              evt_parity[lane]);
    end
  endtask

  // Inputs change at the falling edge, so each is sampled at the next rising edge
  always @(negedge clk) begin
    if (stim != null) begin
      // The outputs before the first reset edge are the flops' start values
      if (edge_count > 0) log_outputs(edge_count);
      stim.cycle(edge_count, code_delay, tdc_valid, tdc_time, tdc_parity, shot_strobe, shot_id);
    end
    if (edge_count > edge_limit) $fatal(1, "watchdog: edge %0d reached", edge_count);
  end

  // Inputs the correlator takes; its reset clears its counters
  always @(posedge clk) begin
    if (xc_rst_n !== 1'b1) begin
      foreach (xc_events_in[lane]) xc_events_in[lane] = 0;
      xc_strobes_in = 0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) xc_events_in[lane] += int'(tdc_valid[lane]);
      xc_strobes_in += int'(shot_strobe);
    end
  end

  // Correlator outputs stay low in its reset
  logic xc_reset_before;
  initial xc_reset_before = 1'b0;

  always @(posedge clk) begin
    if (xc_reset_before && xc_rst_n === 1'b0) begin
      if ({evt_valid, evt_time, evt_parity, xc_strobe, xc_id, code_delay, xc_bus.prdata,
           xc_bus.pready, xc_bus.pslverr, xc_irq} !== '0) begin
        report_error($sformatf("a correlator output is not low in reset at edge %0d", edge_count));
      end
    end
    xc_reset_before <= xc_rst_n !== 1'b1;
  end

  task automatic wait_edge(longint unsigned edge_index);
    while (edge_count < edge_index) @(negedge clk);
  endtask

  function automatic void extend_watchdog(longint unsigned edges);
    if (edge_limit < edge_count + edges) edge_limit = edge_count + edges;
  endfunction

  // Core registers
  task automatic write_reg(logic [11:0] address, logic [31:0] data);
    longint unsigned done_edge;
    apb.write(address, data, done_edge);
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    apb.read(address, data);
  endtask

  // Correlator registers
  task automatic xc_write(logic [11:0] address, logic [31:0] data);
    xapb.write(address, data);
  endtask

  task automatic xc_read(logic [11:0] address, output logic [31:0] data);
    xapb.read(address, data);
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    for (int poll = 0; poll < 1000; poll++) begin
      read_reg(REG_STATUS, status);
      if (status[0] === 1'b1) return;
    end
    $fatal(1, "STATUS.INIT_DONE did not rise");
  endtask

  task automatic configure_top();
    logic [31:0] frame_cfg = '0;
    logic [31:0] window = '0;
    logic [31:0] shot_cfg = '0;
    logic [31:0] filter = 32'hC0304003;
    int timeout = ListenTimeout;
    int prom_k = ChainPromK;
    if (TOP_EN == 0) return;

    // A shorter LISTEN_TIMEOUT than the settings ask for shows what the far-echo check catches
    void'($value$plusargs("listen_timeout=%d", timeout));

    // PROM_K in sixteenths, +prom_k=48 gives back the reset value of 3.0
    void'($value$plusargs("prom_k=%d", prom_k));
    filter[23:16] = 8'(prom_k);
    wait_init_done();
    frame_cfg[SPF_W-1:0] = SPF_W'(FrameShots);
    frame_cfg[31:16] = 16'(timeout);
    window[26:16] = 11'(BINS - 1);
    shot_cfg[7:0] = 8'(tracker.skip_max);
    shot_cfg[20:16] = 5'(spad_count);
    write_reg(REG_FRAME_CFG, frame_cfg);
    write_reg(REG_WINDOW, window);
    write_reg(REG_SHOT_CFG, shot_cfg);
    write_reg(REG_FILTER, filter);
    write_reg(REG_IRQ_ENABLE, 32'h7f);
    snap_check.pixel = rng.below(LANES);
    write_reg(REG_SNAP_CFG, 32'h100 | 32'(snap_check.pixel));
    tracker.shots_per_frame = FrameShots;
    tracker.listen_timeout = timeout;
  endtask

  task automatic enable_top();
    if (TOP_EN != 0) write_reg(REG_CTRL, 32'h1);
  endtask

  function automatic logic [31:0] xc_ctrl(bit code_en, bit mon_en);
    logic [31:0] value = '0;
    value[kl_xc_pkg::CTRL_CODE_EN] = code_en;
    value[kl_xc_pkg::CTRL_MON_EN] = mon_en;
    value[kl_xc_pkg::CTRL_SPAN_LO+:4] = 4'(SpanLog2);
    return value;
  endfunction

  // Code table, control and a cleared index
  task automatic configure_xcorr(bit code_en, bit mon_en);
    for (int entry = 0; entry < CODE_TABLE_ENTRIES; entry++) begin
      xc_write(kl_xc_pkg::XC_TABLE_BASE + 12'(4 * entry), 32'(code_table[entry]));
    end
    xc_write(kl_xc_pkg::XC_IRQ_ENABLE, XcIrqMask);
    xc_write(kl_xc_pkg::XC_CTRL, xc_ctrl(code_en, mon_en) | (32'h1 << kl_xc_pkg::CTRL_SEQ_CLEAR));
  endtask

  function automatic void random_code_table();
    foreach (code_table[entry]) code_table[entry] = rng.below(CODE_DELAY_MAX + 1);
  endfunction

  // Random delays whose top bit within the span is the entry's parity, so that every even run of
  // shots splits evenly between the monitor's two sets. One draw per entry as in the random table,
  // so the scenes drawn after it stay the same.
  function automatic void alternate_code_table();
    int half = SpanNs / 2;
    foreach (code_table[entry]) begin
      int delay = rng.below(CODE_DELAY_MAX + 1);
      code_table[entry] = (entry % 2 == 0) ? (delay & ~half) : (delay | half);
    end
  endfunction

  // Each frame's 64 delays a shuffle of the span in steps of span / 64, so no two shots of a
  // frame come closer than four nanoseconds
  function automatic void spread_code_table();
    int step = SpanNs / FrameShots;
    for (int base = 0; base < CODE_TABLE_ENTRIES; base += FrameShots) begin
      int phase = rng.below(step);
      for (int slot = 0; slot < FrameShots; slot++) code_table[base+slot] = slot * step + phase;
      for (int slot = FrameShots - 1; slot > 0; slot--) begin
        int pick = rng.below(slot + 1);
        int held = code_table[base+slot];
        code_table[base+slot] = code_table[base+pick];
        code_table[base+pick] = held;
      end
    end
  endfunction

  // Shot plans: one period apart, with no jitter, so locked interferers stay locked
  task automatic start_shots();
    next_shot_edge = edge_count + 16;
  endtask

  task automatic plan_shot(kl_coded_scene scene, int shot_index, int frame);
    if (next_shot_edge < edge_count + 2) $fatal(1, "shot planned too late");
    stim.add_shot(next_shot_edge, next_id, shot_index, frame, scene);
    next_id += 8'd1;
    next_shot_edge += 64'(ShotPeriod);
    edge_limit = next_shot_edge + 64'(2 * DrainAllowance);
  endtask

  task automatic plan_frame(kl_coded_scene scene);
    for (int shot = 0; shot < FrameShots; shot++) plan_shot(scene, shot, next_frame);
    next_frame++;
  endtask

  // Scenes
  function automatic real log_uniform(real low, real high);
    return $exp(rng.range($ln(low), $ln(high)));
  endfunction

  // Hard targets of peak SNR 10 or more with 16 SPADs, drawn as in the core's ranging test: the
  // peak bin holds at least 45% of the photons, and the background per bin is the sun rate times
  // the shots. Two targets share a pixel only under dimmer sun, which keeps a frame's counts well
  // below the shots times the SPADs, where the pile-up correction holds. A sun rate given replaces
  // the drawn one.
  function automatic kl_coded_scene target_scene(real sun = -1.0);
    kl_coded_scene scene = new();
    for (int pixel = 0; pixel < LANES; pixel++) begin
      int count = 1 + rng.below(2);
      real drawn = rng.range(0.001, (count == 1) ? 0.004 : 0.0015);
      scene.sun_rate[pixel] = (sun >= 0.0) ? sun : drawn;
      for (int target = 0; target < count; target++) begin
        real bin;
        if (count == 1) bin = rng.range(340.0, 2001.0);
        else if (target == 0) bin = rng.range(340.0, 1100.0);
        else bin = rng.range(1200.0, 2001.0);
        scene.add_hard(pixel, bin, rng.range(4.0, 6.0));
      end
    end
    return scene;
  endfunction

  function automatic real target_snr(kl_coded_scene scene, int pixel, int index);
    real signal = 0.45 * scene.hard[pixel][index].amplitude * FrameShots;
    return signal / $sqrt(signal + scene.sun_rate[pixel] * FrameShots);
  endfunction

  function automatic kl_interferer make_interferer(kl_interferer_kind_e kind, real photons,
                                                   real period_ratio);
    kl_interferer other = new(rng, kind);
    other.coded = coding;
    other.span_log2 = SpanLog2;
    other.period_ratio = period_ratio;
    foreach (other.photons[pixel]) begin
      other.photons[pixel] = photons;
      other.offset_ns[pixel] = rng.range(0.0, real'(BINS - 8));
    end
    return other;
  endfunction

  // End of test: the core's records and the correlator's counters
  task automatic finish_test();
    int                     frames;
    int                     expected_records;
    longint unsigned        deadline;
    logic            [31:0] data;
    int unsigned            forwarded = 0;
    int unsigned            early = 0;
    logic            [31:0] irq_status;
    logic            [31:0] irq_enable;

    while (!stim.idle()) @(negedge clk);
    wait_edge(edge_count + 64'(XcLatency + 2));
    if (TOP_EN != 0 && tracker.waits_for_shots(edge_count)) write_reg(REG_CTRL, 32'h0);

    if (TOP_EN != 0) begin
      frames = tracker.frames;
      expected_records = frames * LANES;
      deadline = edge_count + 64'(ListenTimeout + DrainAllowance);
      while (rec_check.records < expected_records) begin
        @(negedge clk);
        if (edge_count > deadline) begin
          $fatal(1, "watchdog: %0d of %0d records by edge %0d", rec_check.records,
                 expected_records, edge_count);
        end
      end
      wait_edge(edge_count + 64'(QuietEdges));
      if (rec_check.records != expected_records || rec_check.beats % RECORD_BEATS != 0) begin
        report_error($sformatf("%0d records (%0d beats) for %0d frames", rec_check.records,
                               rec_check.beats, frames));
      end
      read_reg(REG_FRAME_COUNT, data);
      if (data[11:0] !== 12'(frames)) begin
        report_error($sformatf("FRAME_COUNT reads %0d, expected %0d", data[11:0], frames));
      end
      read_reg(REG_IRQ_STATUS, data);
      @(negedge clk);
      if (irq !== |data[IRQS-1:0]) begin
        report_error($sformatf("core irq_o is %0b with IRQ_STATUS %02h", irq, data[IRQS-1:0]));
      end
      if (snap_check.beats % SNAP_BEATS != 0) report_error("a snapshot was left unfinished");
      if (!g_top.drains_done()) report_error("a bank drain was left unfinished");
    end

    // Every event taken since the correlator's last reset is forwarded or dropped once. A
    // saturated counter only bounds the count.
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] lane_fwd;
      logic [31:0] lane_early;
      xc_read(kl_xc_pkg::XC_FWD_BASE + 12'(4 * lane), lane_fwd);
      xc_read(kl_xc_pkg::XC_EARLY_BASE + 12'(4 * lane), lane_early);
      forwarded += lane_fwd[15:0];
      early += lane_early[15:0];
      if (lane_fwd[15:0] == 16'hffff || lane_early[15:0] == 16'hffff) begin
        if (int'(lane_fwd[15:0]) + int'(lane_early[15:0]) > xc_events_in[lane]) begin
          report_error($sformatf("lane %0d: FWD_COUNT %0d and EARLY_COUNT %0d after %0d events",
                                 lane, lane_fwd[15:0], lane_early[15:0], xc_events_in[lane]));
        end
      end else if (int'(lane_fwd[15:0]) + int'(lane_early[15:0]) != xc_events_in[lane]) begin
        report_error($sformatf("lane %0d: FWD_COUNT %0d and EARLY_COUNT %0d after %0d events",
                               lane, lane_fwd[15:0], lane_early[15:0], xc_events_in[lane]));
      end
    end
    xc_read(kl_xc_pkg::XC_SHOT_COUNT, data);
    if (data[15:0] != 16'(xc_strobes_in)) begin
      report_error($sformatf("SHOT_COUNT reads %0d after %0d strobes", data[15:0], xc_strobes_in));
    end
    xc_read(kl_xc_pkg::XC_STATUS, data);
    xc_read(kl_xc_pkg::XC_MON_COUNT, data);
    xc_read(kl_xc_pkg::XC_IRQ_ENABLE, irq_enable);
    xc_read(kl_xc_pkg::XC_IRQ_STATUS, irq_status);
    @(negedge clk);
    if (xc_irq !== |(irq_status & irq_enable & XcIrqMask)) begin
      report_error($sformatf("correlator irq_o is %0b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
                             xc_irq, irq_status, irq_enable));
    end

    $fwrite(scene_fd, "end %0d\n", edge_count - 1);
    $display("kl_chain_tb: test %s seed %0d: %0d strobes, %0d events, %0d lost in the TDC,",
             test_name, seed, stim.strobes, stim.tdc.events_sent, stim.tdc.lost);
    $display("kl_chain_tb: %0d forwarded, %0d early, %0d frames, %0d records", forwarded, early,
             (TOP_EN != 0) ? tracker.frames : 0, rec_check.records);
  endtask

  `include "kl_chain_tests.svh"
  `include "kl_chain_coded.svh"
  `include "kl_chain_reset.svh"

  initial begin
    string scene_name;
    string rec_name;
    string snap_name;

    rst_n = 1'b0;
    xc_rst_n = 1'b0;
    tdc_valid = '0;
    tdc_time = '0;
    tdc_parity = '0;
    shot_strobe = 1'b0;
    shot_id = '0;
    rec_bus.tready = 1'b0;
    snap_bus.tready = 1'b0;

    scene_name = "scene.txt";
    rec_name = "records.txt";
    snap_name = "snap.txt";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scene=%s", scene_name));
    void'($value$plusargs("records=%s", rec_name));
    void'($value$plusargs("snap=%s", snap_name));
    void'($value$plusargs("coding=%d", coding));
    void'($value$plusargs("log_events=%d", log_events));
    scene_fd = $fopen(scene_name, "w");
    rec_fd   = $fopen(rec_name, "w");
    snap_fd  = $fopen(snap_name, "w");
    if (scene_fd == 0 || rec_fd == 0 || snap_fd == 0) $fatal(1, "cannot open the output files");

    // One stream per process, so the scene does not depend on the simulator's scheduling
    rng = new(64'(seed));
    stim = new(rng.fork_stream(), scene_fd);

    // Long monitor runs keep the events out of the scene, which then only the score reads
    if (!log_events) begin
      stim.event_fd = $fopen("/dev/null", "w");
      if (stim.event_fd == 0) $fatal(1, "cannot open /dev/null");
    end
    stim.frame_shots = FrameShots;
    stim.period_ns = 3.0 * real'(ShotPeriod);
    stim.plant.spad_count = spad_count;
    stim.plant.listen_ns = 3.0 * real'(ListenTimeout - 1 - TdcLatency);
    stim.tdc.deliver_limit = ListenTimeout - 1;
    tracker = new();
    apb = new(apb_bus, scene_fd);
    apb.tracker = tracker;
    apb.idle();
    xapb = new(xc_bus, scene_fd);
    xapb.idle();
    rec_check  = new();
    snap_check = new();
    rec_sink   = new(rec_bus, "rec", rec_fd, rng.fork_stream(), rec_check);
    snap_sink  = new(snap_bus, "snap", snap_fd, rng.fork_stream(), snap_check);
    rec_sink.ready_rate  = 0.7;
    rec_sink.stall_rate  = 0.001;
    snap_sink.ready_rate = 0.8;
    fork
      rec_sink.run();
      snap_sink.run();
    join_none

    $fwrite(scene_fd, "build 1 1 1\n");
    $fwrite(scene_fd, "seed %0d\n", seed);
    $fwrite(scene_fd, "test %s coding %0d\n", test_name, coding);
    $fwrite(scene_fd, "reset 0 %0d\n", ResetEdges - 1);
    $fwrite(scene_fd, "xreset 0 %0d\n", ResetEdges - 1);
    wait_edge(64'(ResetEdges));
    rst_n = 1'b1;
    xc_rst_n = 1'b1;

    run_chain_test(test_name);
    finish_test();

    $fclose(scene_fd);
    $fclose(rec_fd);
    $fclose(snap_fd);
    if (error_count == 0) begin
      $display("kl_chain_tb: PASS test %s seed %0d at edge %0d", test_name, seed, edge_count);
    end else begin
      $display("kl_chain_tb: FAIL test %s seed %0d with %0d errors", test_name, seed, error_count);
    end
    $finish;
  end

endmodule
