// Chained testbench: the shot scheduler, the correlator and the ranging core on one plant
module kl_schain_tb;
  import kl_pkg::*;
  import kl_tb_pkg::*;
  import kl_sc_plant_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam int ResetEdges = 8;

  // System settings for a 256 ns span and a TDC that delivers a detection 22 cycles after its
  // raw time. The listen window ends at 2,048 ns plus the span.
  localparam int SpanLog2 = 8;
  localparam int SpanNs = 1 << SpanLog2;
  localparam int TdcLatency = 22;
  localparam int XcLatency = 3;
  localparam int ListenEdges = (BINS + SpanNs + 2) / 3;
  localparam int ListenTimeout = ListenEdges + TdcLatency + XcLatency;
  localparam int SlotMinRule = ListenEdges + TdcLatency + XcLatency + 1;
  localparam int SlotMinFloor = 834;
  localparam int SlotMin = (SlotMinRule > SlotMinFloor) ? SlotMinRule : SlotMinFloor;
  localparam int FrameShots = 64;
  localparam int ChainPromK = 8 * 16;
  localparam real MirrorPeriod = 166_500.0;

  // A strobe after sched edge E is taken by the correlator and the driver at E + 1 and by the
  // core at E + 4
  localparam int ShotLag = 1;
  localparam int TopLag = ShotLag + XcLatency;

  // Events later than this raw time are logged for the own-shot and own-frame checks
  localparam real FarNs = 2200.0;
  localparam int QuietEdges = 2000;
  localparam int ProcessAllowance = 110_000;

  // kl_sched registers
  localparam logic [11:0] ScCtrl = 12'h000;
  localparam logic [11:0] ScStatus = 12'h004;
  localparam logic [11:0] ScIrqEnable = 12'h00C;
  localparam logic [11:0] ScTMin = 12'h020;
  localparam logic [11:0] ScTMax = 12'h024;
  localparam logic [11:0] ScTJump = 12'h028;
  localparam logic [11:0] ScDutyTol = 12'h02C;
  localparam logic [11:0] ScEdgeTimeout = 12'h030;
  localparam logic [11:0] ScTrack = 12'h034;
  localparam logic [11:0] ScOffset = 12'h040;
  localparam logic [11:0] ScSlotMin = 12'h044;
  localparam logic [11:0] ScFrameShots = 12'h048;
  localparam logic [11:0] ScWindows = 12'h04C;
  localparam logic [11:0] ScPulseEnergy = 12'h050;
  localparam logic [11:0] ScRefillPeriod = 12'h054;
  localparam logic [11:0] ScRegionCap = 12'h058;
  localparam logic [11:0] ScRegionRefill = 12'h05C;
  localparam logic [11:0] ScGlobalCap = 12'h060;
  localparam logic [11:0] ScGlobalRefill = 12'h064;
  localparam logic [11:0] ScLandingLead = 12'h068;
  localparam logic [11:0] ScStrobeCount = 12'h080;
  localparam logic [11:0] ScDeniedCount = 12'h088;
  localparam logic [11:0] ScLateCount = 12'h08C;
  localparam logic [11:0] ScSpacingCount = 12'h090;
  localparam logic [11:0] ScMissedCount = 12'h094;
  localparam logic [11:0] ScFillCount = 12'h098;
  localparam logic [11:0] ScLogGroup = 12'h0C0;
  localparam logic [11:0] ScLogPhase = 12'h0C4;
  localparam logic [11:0] ScLogCounts = 12'h0C8;
  localparam logic [11:0] ScGlobalCredit = 12'h0E0;
  localparam logic [11:0] ScRegionCredit = 12'h100;
  localparam logic [11:0] ScSegBase = 12'h800;
  localparam int ScEnable = 0;
  localparam int ScFaultClear = 1;
  localparam int ScSwap = 2;
  localparam int ScStatClear = 3;
  localparam int ScLogPop = 4;
  localparam int ScCompleting = 5;
  localparam int ScRegions = 64;

  // kl_xcorr registers
  localparam logic [11:0] XcCtrl = 12'h000;
  localparam logic [11:0] XcStatus = 12'h004;
  localparam logic [11:0] XcIrqStatus = 12'h008;
  localparam logic [11:0] XcIrqEnable = 12'h00C;
  localparam logic [11:0] XcShotCount = 12'h014;
  localparam logic [11:0] XcMonCount = 12'h018;
  localparam logic [11:0] XcFwdBase = 12'h100;
  localparam logic [11:0] XcEarlyBase = 12'h140;
  localparam logic [11:0] XcTableBase = 12'h400;
  localparam logic [31:0] XcIrqMask = 32'hf;

  // kl_top registers
  localparam logic [11:0] TopCtrl = 12'h000;
  localparam logic [11:0] TopStatus = 12'h004;
  localparam logic [11:0] TopIrqStatus = 12'h00C;
  localparam logic [11:0] TopIrqEnable = 12'h010;
  localparam logic [11:0] TopFrameCount = 12'h014;
  localparam logic [11:0] TopFrameCfg = 12'h040;
  localparam logic [11:0] TopWindow = 12'h044;
  localparam logic [11:0] TopShotCfg = 12'h04C;
  localparam logic [11:0] TopFilter = 12'h058;
  localparam logic [11:0] TopSnapCfg = 12'h070;

  // Clock, resets and edge count. Rising edge k is at 1.5 + 3 k ns, as the plant expects.
  logic            clk = 1'b0;
  logic            sc_rst_n;
  logic            xc_rst_n;
  logic            rst_n;
  longint unsigned edge_count = 0;
  longint unsigned edge_limit = 64'd4_000_000;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Buses
  kl_sc_plant_if plant_bus ();
  kl_tb_apb_if sc_bus (.clk(clk));
  kl_tb_apb_if xc_bus (.clk(clk));
  kl_tb_apb_if apb_bus (.clk(clk));
  kl_tb_axis_if rec_bus (.clk(clk));
  kl_tb_axis_if snap_bus (.clk(clk));

  assign sc_bus.rst_n = sc_rst_n;
  assign xc_bus.rst_n = xc_rst_n;
  assign apb_bus.rst_n = rst_n;
  assign rec_bus.rst_n = rst_n;
  assign snap_bus.rst_n = rst_n;
  assign sc_bus.edge_count = edge_count;
  assign xc_bus.edge_count = edge_count;
  assign apb_bus.edge_count = edge_count;
  assign rec_bus.edge_count = edge_count;
  assign snap_bus.edge_count = edge_count;

  // Scheduler to correlator and driver
  logic                  sc_strobe;
  logic [           7:0] sc_id;
  logic                  sc_fire;
  logic                  sc_arm;
  logic                  sc_irq;

  // TDC to correlator, correlator to core
  logic [     LANES-1:0] tdc_valid;
  logic [LANES*TS_W-1:0] tdc_time;
  logic [     LANES-1:0] tdc_parity;
  logic [     LANES-1:0] evt_valid;
  logic [LANES*TS_W-1:0] evt_time;
  logic [     LANES-1:0] evt_parity;
  logic                  xc_strobe;
  logic [ SHOT_ID_W-1:0] xc_id;
  logic [           9:0] code_delay;
  logic                  xc_irq;
  logic                  irq;

  // Design
  kl_sched u_sched (
      .clk           (clk),
      .rst_n         (sc_rst_n),
      .mirror_sense_i(plant_bus.sense),
      .mirror_ok_i   (plant_bus.ok),
      .emit_toggle_i (plant_bus.toggle),
      .shot_strobe_o (sc_strobe),
      .shot_id_o     (sc_id),
      .fire_o        (sc_fire),
      .laser_arm_o   (sc_arm),
      .psel_i        (sc_bus.psel),
      .penable_i     (sc_bus.penable),
      .pwrite_i      (sc_bus.pwrite),
      .paddr_i       (sc_bus.paddr),
      .pwdata_i      (sc_bus.pwdata),
      .pstrb_i       (sc_bus.pstrb),
      .pprot_i       (sc_bus.pprot),
      .prdata_o      (sc_bus.prdata),
      .pready_o      (sc_bus.pready),
      .pslverr_o     (sc_bus.pslverr),
      .irq_o         (sc_irq)
  );

  kl_xcorr u_xcorr (
      .clk          (clk),
      .rst_n        (xc_rst_n),
      .tdc_valid_i  (tdc_valid),
      .tdc_time_i   (tdc_time),
      .tdc_parity_i (tdc_parity),
      .shot_strobe_i(sc_strobe),
      .shot_id_i    (sc_id),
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

  kl_top u_top (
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

  bind kl_top kl_hist_mon u_hist_mon (
      .clk       (clk),
      .rst_n     (rst_n),
      .edge_index(kl_schain_tb.edge_count),
      .bank0     (u_bank0_if),
      .bank1     (u_bank1_if)
  );

  // TDC lanes. Each event keeps the edge of the shot that made it, so that the checker can
  // tell whether it reached the correlator and the core within that shot and its frame.
  typedef struct {
    longint unsigned edge_index;
    logic [TS_W-1:0] stamp;
    logic            parity;
    longint unsigned shot;
    bit              far;
  } tdc_item_t;

  class schain_tdc;
    int              tdc_latency             = TdcLatency;
    tdc_item_t       lanes      [LANES] [$];
    longint unsigned next_free  [LANES];
    int unsigned     sent                    = 0;
    int unsigned     lost                    = 0;
    int unsigned     far_sent                = 0;
    kl_rng           rng;

    function new(kl_rng rng);
      this.rng = rng;
      foreach (next_free[lane]) next_free[lane] = 0;
    endfunction

    // A detection at t ns after the shot's time zero is delivered tdc_latency + t / 3 cycles
    // later, one per lane and cycle. What the lane cannot deliver within the listen window is
    // lost.
    function void deliver(longint unsigned shot_edge, int lane, const ref real detections[$]);
      foreach (detections[index]) begin
        tdc_item_t       item;
        int              stamp = int'($floor(detections[index] * TICKS_PER_NS));
        longint unsigned edge_index = shot_edge + 64'(tdc_latency + stamp / TICKS_PER_CYCLE);
        if (stamp > TIME_MAX) continue;
        if (edge_index < next_free[lane]) edge_index = next_free[lane];
        if (edge_index >= shot_edge + 64'(tdc_latency + ListenEdges)) begin
          lost++;
          continue;
        end
        item.edge_index = edge_index;
        item.stamp = stamp[TS_W-1:0];
        item.parity = ^item.stamp;
        item.shot = shot_edge;
        item.far = detections[index] >= FarNs;
        lanes[lane].push_back(item);
        next_free[lane] = edge_index + 1;
      end
    endfunction

    function bit idle();
      foreach (lanes[lane]) if (lanes[lane].size() != 0) return 0;
      return 1;
    endfunction

    function void drive(longint unsigned edge_index, int fd, output logic [LANES-1:0] valid,
                        output logic [LANES*TS_W-1:0] stamps, output logic [LANES-1:0] parity);
      longint unsigned noise = rng.next();
      valid  = '0;
      stamps = (LANES * TS_W)'({4{rng.next()}});
      parity = noise[LANES-1:0];
      for (int lane = 0; lane < LANES; lane++) begin
        if (lanes[lane].size() == 0 || lanes[lane][0].edge_index != edge_index) continue;
        begin
          tdc_item_t item = lanes[lane].pop_front();
          valid[lane] = 1'b1;
          stamps[lane*TS_W+:TS_W] = item.stamp;
          parity[lane] = item.parity;
          sent++;
          $fwrite(fd, "event %0d %0d %0d %0d\n", edge_index, lane, item.stamp, item.parity);
          if (item.far) begin
            far_sent++;
            $fwrite(fd, "far %0d %0d %0d\n", edge_index, lane, item.shot);
          end
        end
      end
    endfunction
  endclass

  // Plant and bench state
  kl_rng            rng;
  kl_sc_mirror      mirror;
  kl_sc_laser       laser;
  kl_sc_meter       meter;
  kl_coded_plant    photons;
  schain_tdc        tdc;
  kl_frame_tracker  tracker;
  kl_apb_master     apb;
  kl_xc_apb_master  xapb;
  kl_record_checker rec_check;
  kl_snap_checker   snap_check;
  kl_axis_sink      rec_sink;
  kl_axis_sink      snap_sink;

  string            test_name = "smoke";
  int unsigned      seed = 1;
  int               scene_fd = 0;
  int               sc_fd = 0;
  int               rec_fd = 0;
  int               snap_fd = 0;
  int               target_misses = 0;

  // The active segment table, what the bench last wrote to kl_sched and its belief of the
  // block's state
  kl_sc_table       table_now;
  bit               sc_enabled = 0;
  int               pulse_energy = 1;
  int               code_table          [256];
  kl_coded_scene    scene_lit;
  kl_coded_scene    scene_dark;

  // Every strobe of kl_sched, as the plant saw it
  typedef struct {
    longint edge_index;
    int     id;
    bit     fire;
    bit     arm;
    int     delay;
  } strobe_record_t;

  strobe_record_t        strobes            [    $];
  longint                last_strobe = -1;
  int                    group_fill = 0;
  int                    groups_done = 0;
  int                    emitted = 0;

  // Correlator inputs taken since its last reset
  int unsigned           xc_events_in       [LANES] = '{default: 0};
  int unsigned           xc_strobes_in = 0;

  // Levels as the first synchronizer flops sample them, and the scene of kl_sched
  logic                  sc_rst_seen;
  logic           [ 2:0] in_seen;
  longint                seen_edge = 0;
  bit                    logging = 0;
  bit                    logged_once = 0;
  logic                  logged_rst;
  logic           [ 2:0] logged_in;
  logic           [11:0] logged_out;
  logic           [ 9:0] logged_delay;
  logic                  logged_xc_irq;
  bit                    xc_logged_once = 0;
  bit                    sc_reset_ever = 0;

  // Resets as sampled at the edge, so that the outputs after it can be checked
  bit                    xc_reset_edge = 0;
  bit                    top_reset_edge = 0;

  always @(posedge clk) begin
    xc_reset_edge = xc_rst_n === 1'b0;
    top_reset_edge = rst_n === 1'b0;
    seen_edge = longint'(edge_count);
    sc_rst_seen = sc_rst_n;
    in_seen = {plant_bus.sense, plant_bus.ok, plant_bus.toggle};
    if (xc_rst_n !== 1'b1) begin
      foreach (xc_events_in[lane]) xc_events_in[lane] = 0;
      xc_strobes_in = 0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) xc_events_in[lane] += int'(tdc_valid[lane]);
      xc_strobes_in += int'(sc_strobe === 1'b1);
    end
  end

  // The outputs of all three blocks half a cycle after the edge, then the TDC for the next edge
  always @(negedge clk) begin
    if (logging) begin
      sched_edge(seen_edge);
      xcorr_outputs(longint'(edge_count));
      reset_outputs(seen_edge);
    end
    if (tdc != null) tdc.drive(edge_count, scene_fd, tdc_valid, tdc_time, tdc_parity);
    if (edge_count > edge_limit) $fatal(1, "watchdog: edge %0d reached", edge_count);
  end

  task automatic sched_edge(longint edge_index);
    logic [11:0] outputs = {sc_strobe, sc_id, sc_fire, sc_arm, sc_irq};

    if (!logged_once || sc_rst_seen !== logged_rst) begin
      $fwrite(sc_fd, "rst %0d %0d\n", edge_index, sc_rst_seen);
    end
    if (!logged_once || in_seen !== logged_in) begin
      $fwrite(sc_fd, "in %0d %0d %0d %0d\n", edge_index, in_seen[2], in_seen[1], in_seen[0]);
    end
    if (!logged_once || outputs !== logged_out) begin
      $fwrite(sc_fd, "out %0d %0d %0d %0d %0d %0d\n", edge_index, sc_strobe, sc_id, sc_fire,
              sc_arm, sc_irq);
    end
    logged_once = 1;
    logged_rst  = sc_rst_seen;
    logged_in   = in_seen;
    logged_out  = outputs;

    if (sc_rst_seen === 1'b0) begin
      sc_reset_ever = 1;
      last_strobe = -1;
      group_fill = 0;
      meter.note_reset(edge_index);
      if ({outputs, sc_bus.prdata, sc_bus.pready, sc_bus.pslverr} !== '0) begin
        report_error($sformatf("a scheduler output is not low after reset edge %0d", edge_index));
      end
    end
    if (sc_reset_ever && $isunknown({outputs, sc_bus.pready})) begin
      report_error($sformatf("a scheduler output is unknown after edge %0d", edge_index));
    end
    if (sc_strobe !== 1'b1 && (sc_id !== '0 || sc_fire !== 1'b0)) begin
      report_error(
          $sformatf(
          "shot ID %0d or fire %0b without a strobe after edge %0d", sc_id, sc_fire, edge_index));
    end
    meter.last_edge = edge_index;
    if (sc_strobe === 1'b1) take_strobe(edge_index);
  endtask

  // A strobe after edge E: the correlator and the driver take it at E + 1, with the code delay
  // that the correlator shows before that edge. The plant answers a fired shot with our returns
  // from the emission time, and any shot with sunlight.
  task automatic take_strobe(longint edge_index);
    longint unsigned shot_edge = 64'(edge_index + ShotLag);
    int delay = 0;
    bit fired = (sc_fire === 1'b1) && (sc_arm === 1'b1);
    real true_phase = mirror.phase_at(real'(edge_index));
    longint number = longint'($floor(true_phase));
    longint fraction = longint'($floor((true_phase - real'(number)) * real'(PHASE_FULL)));
    real detections[$];

    if (last_strobe >= 0 && edge_index - last_strobe < SlotMinFloor) begin
      report_error(
          $sformatf(
          "strobes at edges %0d and %0d, closer than %0d", last_strobe, edge_index, SlotMinFloor));
    end
    last_strobe = edge_index;
    if ($isunknown(code_delay))
      report_error($sformatf("code delay unknown at edge %0d", shot_edge));
    else delay = int'(code_delay);
    strobes.push_back('{edge_index: edge_index, id: int'(sc_id), fire: sc_fire, arm: sc_arm,
                      delay: delay});
    if (group_fill == 0) group_fill = 1;
    else group_fill++;
    if (group_fill >= FrameShots) begin
      group_fill = 0;
      groups_done++;
    end

    laser.shot(edge_index, sc_fire, sc_arm, delay);
    emitted += fired;
    $fwrite(scene_fd, "strobe %0d %0d\n", shot_edge, sc_id);
    $fwrite(scene_fd, "xcode %0d %0d\n", shot_edge, delay);
    $fwrite(scene_fd, "shot %0d %0d %0d %0d %0d %0d %0d %0d\n", shot_edge, sc_id, sc_fire, sc_arm,
            fired, delay, number, fraction);
    if (scene_lit == null) return;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      photons.shot(fired ? scene_lit : scene_dark, pixel, 0, real'(delay), 3.0 * real'(shot_edge),
                   3.0 * real'(SlotMin), detections);
      tdc.deliver(shot_edge, pixel, detections);
    end
  endtask

  // The correlator's and the core's outputs are low after each edge of their own reset
  task automatic reset_outputs(longint edge_index);
    if (xc_reset_edge && {evt_valid, evt_time, evt_parity, xc_strobe, xc_id, code_delay,
                          xc_bus.prdata, xc_bus.pready, xc_bus.pslverr, xc_irq} !== '0) begin
      report_error($sformatf("a correlator output is not low after reset edge %0d", edge_index));
    end
    if (top_reset_edge && {apb_bus.prdata, apb_bus.pready, apb_bus.pslverr, rec_bus.tvalid,
                           rec_bus.tdata, rec_bus.tlast, snap_bus.tvalid, snap_bus.tdata,
                           snap_bus.tlast, irq} !== '0) begin
      report_error($sformatf("a core output is not low after reset edge %0d", edge_index));
    end
  endtask

  // Correlator outputs at the edge at which the core samples them
  task automatic xcorr_outputs(longint edge_index);
    if ($isunknown({evt_valid, xc_strobe, code_delay, xc_irq})) begin
      report_error($sformatf("correlator valid, strobe, code or irq unknown at edge %0d", edge_index
                   ));
      return;
    end
    if (xc_strobe) begin
      if ($isunknown(xc_id)) report_error($sformatf("shot ID unknown at edge %0d", edge_index));
      $fwrite(scene_fd, "xstrobe %0d %0d\n", edge_index, xc_id);
      tracker.strobe(64'(edge_index), xc_id);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (!evt_valid[lane]) continue;
      $fwrite(scene_fd, "xout %0d %0d %0d %0d\n", edge_index, lane, evt_time[lane*TS_W+:TS_W],
              evt_parity[lane]);
    end
    if (!xc_logged_once || code_delay !== logged_delay) begin
      $fwrite(scene_fd, "xdelay %0d %0d\n", edge_index, code_delay);
    end
    if (!xc_logged_once || xc_irq !== logged_xc_irq) begin
      $fwrite(scene_fd, "xirq %0d %0d\n", edge_index, xc_irq);
    end
    xc_logged_once = 1;
    logged_delay   = code_delay;
    logged_xc_irq  = xc_irq;
  endtask

  task automatic wait_edge(longint edge_index);
    while (longint'(edge_count) < edge_index) @(negedge clk);
  endtask

  task automatic wait_cycles(longint cycles);
    wait_edge(longint'(edge_count) + cycles);
  endtask

  // kl_sched's requester, logged in the scheduler's scene at the edge that ended each access
  task automatic sc_apb_idle();
    sc_bus.psel = 1'b0;
    sc_bus.penable = 1'b0;
    sc_bus.pwrite = 1'b0;
    sc_bus.paddr = '0;
    sc_bus.pwdata = '0;
    sc_bus.pstrb = '0;
    sc_bus.pprot = '0;
  endtask

  task automatic sc_setup_phase(bit write, logic [11:0] address, logic [31:0] wdata);
    sc_bus.psel = 1'b1;
    sc_bus.penable = 1'b0;
    sc_bus.pwrite = write;
    sc_bus.paddr = address;
    sc_bus.pwdata = write ? wdata : '0;
    sc_bus.pstrb = write ? 4'hf : 4'h0;
    sc_bus.pprot = '0;
  endtask

  task automatic sc_access_phase(bit write, logic [11:0] address, logic [31:0] wdata,
                                 output logic [31:0] rdata, output longint done_edge);
    int waits = 0;
    bit slverr;
    sc_bus.penable = 1'b1;
    forever begin
      done_edge = longint'(edge_count);
      @(posedge clk);
      if (sc_bus.pready === 1'b1) break;
      report_error($sformatf(
                   "scheduler APB wait state at edge %0d (address %03h)", done_edge, address));
      if (++waits > 16) $fatal(1, "scheduler APB access at %03h never completed", address);
      @(negedge clk);
    end
    rdata  = sc_bus.prdata;
    slverr = sc_bus.pslverr;
    if ($isunknown({slverr, rdata})) begin
      report_error(
          $sformatf(
          "scheduler APB response with unknown bits at edge %0d (address %03h)", done_edge, address
          ));
    end
    $fwrite(sc_fd, "apb %0d %0d %03h %08h %01h %08h %0d\n", done_edge, write, address,
            write ? wdata : 32'h0, write ? 4'hf : 4'h0, rdata, slverr);
    if (slverr !== 1'b0) begin
      report_error($sformatf(
                   "scheduler APB %s %03h ended with pslverr at edge %0d",
                   write ? "write" : "read",
                   address,
                   done_edge
                   ));
    end
    if (write) note_sched_write(done_edge, address, wdata);
    @(negedge clk);
    sc_apb_idle();
  endtask

  task automatic sc_write(logic [11:0] address, logic [31:0] data);
    logic [31:0] unused;
    longint done_edge;
    @(negedge clk);
    sc_setup_phase(1'b1, address, data);
    @(negedge clk);
    sc_access_phase(1'b1, address, data, unused, done_edge);
  endtask

  task automatic sc_read(logic [11:0] address, output logic [31:0] data);
    longint done_edge;
    @(negedge clk);
    sc_setup_phase(1'b0, address, '0);
    @(negedge clk);
    sc_access_phase(1'b0, address, '0, data, done_edge);
  endtask

  // Settings the plant's meter and laser must know. The governor's settings are only written
  // while the block is Off, where they take effect at the edge after the write.
  function automatic void note_sched_write(longint done_edge, logic [11:0] address,
                                           logic [31:0] data);
    case (address)
      ScCtrl: begin
        if (data[ScEnable] && !sc_enabled) $fwrite(scene_fd, "gap %0d enable\n", done_edge);
        if (!data[ScEnable] && sc_enabled) $fwrite(scene_fd, "gap %0d disable\n", done_edge);
        sc_enabled = data[ScEnable];
      end
      ScPulseEnergy: begin
        if (sc_enabled) $fatal(1, "PULSE_ENERGY written while enabled");
        pulse_energy = int'(data[15:0]);
        laser.energy = pulse_energy;
      end
      ScRefillPeriod: begin
        if (sc_enabled) $fatal(1, "REFILL_PERIOD written while enabled");
        meter.note_refill_period(done_edge, longint'(data[23:0]));
      end
      ScRegionCap, ScGlobalCap, ScRegionRefill, ScGlobalRefill: begin
        kl_sc_setting_e kind = (address == ScRegionCap) ? SET_REGION_CAP :
            (address == ScGlobalCap) ? SET_GLOBAL_CAP :
            (address == ScRegionRefill) ? SET_REGION_REFILL : SET_GLOBAL_REFILL;
        if (sc_enabled) $fatal(1, "a cap or refill written while enabled");
        meter.note_setting(kind, done_edge, done_edge + 1, longint'(data[23:0]));
      end
      default: ;
    endcase
  endfunction

  // kl_top's requester; reads are logged for the core's register check
  task automatic top_write(logic [11:0] address, logic [31:0] data);
    longint unsigned done_edge;
    apb.write(address, data, done_edge);
  endtask

  task automatic top_read(logic [11:0] address, output logic [31:0] data);
    longint unsigned done_edge;
    bit slverr;
    apb.transfer(1'b0, address, '0, data, slverr, done_edge);
    $fwrite(scene_fd, "read %0d %03h %08h %0d\n", done_edge, address, data, slverr);
    if (slverr !== 1'b0) report_error($sformatf("core read %03h ended with pslverr", address));
  endtask

  task automatic xc_write(logic [11:0] address, logic [31:0] data);
    xapb.write(address, data);
  endtask

  task automatic xc_read(logic [11:0] address, output logic [31:0] data);
    xapb.read(address, data);
  endtask

  `include "kl_schain_tests.svh"

  function automatic longint unsigned name_hash(string name);
    longint unsigned hash = 64'd5381;
    for (int index = 0; index < name.len(); index++) hash = hash * 33 + 64'(name[index]);
    return hash & 64'hffff_ffff;
  endfunction

  initial begin
    automatic string scene_name = "scene.txt";
    automatic string sc_name = "sched_scene.txt";
    automatic string rec_name = "records.txt";
    automatic string snap_name = "snap.txt";

    sc_rst_n = 1'b0;
    xc_rst_n = 1'b0;
    rst_n = 1'b0;
    tdc_valid = '0;
    tdc_time = '0;
    tdc_parity = '0;
    rec_bus.tready = 1'b0;
    snap_bus.tready = 1'b0;
    sc_apb_idle();

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scene=%s", scene_name));
    void'($value$plusargs("sched_scene=%s", sc_name));
    void'($value$plusargs("records=%s", rec_name));
    void'($value$plusargs("snap=%s", snap_name));
    void'($value$plusargs("probe=%s", probe));
    scene_fd = $fopen(scene_name, "w");
    sc_fd = $fopen(sc_name, "w");
    rec_fd = $fopen(rec_name, "w");
    snap_fd = $fopen(snap_name, "w");
    if (scene_fd == 0 || sc_fd == 0 || rec_fd == 0 || snap_fd == 0) begin
      $fatal(1, "cannot open the output files");
    end

    // The test thread draws from rng, every part of the plant from a stream of its own. The test's
    // name goes into the seed, so that the tests of one seed do not share their mirror and scene.
    rng = new(64'(seed) ^ (name_hash(test_name) << 32));
    mirror = new(plant_bus, rng.fork_stream());
    meter = new(mirror);
    laser = new(plant_bus, rng.fork_stream(), meter);
    laser.span_ns = SpanNs;
    photons = new(rng.fork_stream());
    photons.spad_count = 16;
    photons.listen_ns = real'(BINS + SpanNs);
    tdc = new(rng.fork_stream());
    if (probe == "latency") tdc.tdc_latency = TdcLatency + 70;
    tracker = new();
    apb = new(apb_bus, scene_fd);
    apb.tracker = tracker;
    apb.idle();
    xapb = new(xc_bus, scene_fd);
    xapb.idle();
    rec_check = new();
    snap_check = new();
    rec_sink = new(rec_bus, "rec", rec_fd, rng.fork_stream(), rec_check);
    snap_sink = new(snap_bus, "snap", snap_fd, rng.fork_stream(), snap_check);
    rec_sink.ready_rate = 0.7;
    rec_sink.stall_rate = 0.001;
    snap_sink.ready_rate = 0.8;
    fork
      rec_sink.run();
      snap_sink.run();
    join_none

    // The mirror rests until the test starts it, and every input is driven before edge 0
    plant_bus.sense = 1'b0;
    plant_bus.ok = 1'b1;
    laser.start();

    $fwrite(sc_fd, "cfg seed %0d\n", seed);
    $fwrite(sc_fd, "cfg test %s\n", test_name);
    if (probe != "") $fwrite(sc_fd, "cfg probe %s\n", probe);
    $fwrite(scene_fd, "build 1 1 1\n");
    $fwrite(scene_fd, "seed %0d\n", seed);
    $fwrite(scene_fd, "test %s\n", test_name);
    $fwrite(scene_fd,
            "setting slot_min %0d frame_shots %0d listen_timeout %0d tdc_latency %0d period %0d\n",
            SlotMin, FrameShots, ListenTimeout, tdc.tdc_latency, int'(MirrorPeriod));
    $fwrite(scene_fd, "reset 0 %0d\n", ResetEdges - 1);
    $fwrite(scene_fd, "xreset 0 %0d\n", ResetEdges - 1);
    logging = 1;
    wait_edge(ResetEdges);
    sc_rst_n = 1'b1;
    xc_rst_n = 1'b1;
    rst_n = 1'b1;
    wait_edge(ResetEdges + 2);

    run_test(test_name);
    finish_test();

    $fclose(scene_fd);
    $fclose(sc_fd);
    $fclose(rec_fd);
    $fclose(snap_fd);
    if (error_count == 0) begin
      $display("kl_schain_tb: PASS test %s seed %0d at edge %0d", test_name, seed, edge_count);
    end else begin
      $display("kl_schain_tb: FAIL test %s seed %0d with %0d errors", test_name, seed, error_count);
    end
    $finish;
  end

endmodule
