// Testbench of kl_xcorr at full lane rate, checked against the reference model
module kl_xc_tb;
  import kl_xc_pkg::*;
  import kl_tb_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam realtime DriveDelay = HalfPeriod / 2;
  localparam int Lanes = XC_LANES;
  localparam int TsW = XC_TS_W;
  localparam int ResetEdges = 8;
  localparam int DrainEdges = 16;

  // Monitor registers and rules of the interface specification
  localparam logic [11:0] MonPeak = 12'h020;
  localparam logic [11:0] MonMean = 12'h024;
  localparam logic [11:0] MonTotalA = 12'h028;
  localparam logic [11:0] MonTotalB = 12'h02c;
  localparam logic [11:0] MonShots = 12'h030;
  localparam logic [31:0] MonCfgReset = 32'h0060_4040;
  localparam int IrqUndecided = 4;
  localparam logic [31:0] IrqAll = 32'h1f;
  localparam int StatusFlag = 21;
  localparam int StatusUndecided = 22;
  localparam int MonLatchEdges = 13;
  localparam int MonBinShift = 7;
  localparam int MonBinMax = 4095;
  localparam int MonBinCount = 192;

  // Clock, reset and edge count. The clock starts low without a falling edge at time 0, which
  // some simulators would show to the driver and others not.
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned edge_count = 0;
  longint unsigned edge_limit = 64'd50_000;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Design
  logic [    Lanes-1:0] tdc_valid;
  logic [Lanes*TsW-1:0] tdc_time;
  logic [    Lanes-1:0] tdc_parity;
  logic                 strobe_in;
  logic [  XC_ID_W-1:0] id_in;
  logic [    Lanes-1:0] evt_valid;
  logic [Lanes*TsW-1:0] evt_time;
  logic [    Lanes-1:0] evt_parity;
  logic                 strobe_out;
  logic [  XC_ID_W-1:0] id_out;
  logic [  DELAY_W-1:0] code_delay;
  logic                 irq;

  kl_tb_apb_if apb_bus (.clk(clk));

  assign apb_bus.rst_n = rst_n;
  assign apb_bus.edge_count = edge_count;

  kl_xcorr u_dut (
      .clk          (clk),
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
      .irq_o        (irq)
  );

  // Models. The test thread draws from rng, the driver, plant and TDC from streams of their own.
  kl_rng                 rng;
  kl_rng                 drive_rng;
  kl_rng                 plant_rng;
  kl_tdc                 tdc;
  kl_apb_master          apb;

  string                 test_name = "random";
  int unsigned           seed = 1;
  int                    scene_fd = 0;
  int                    master_fd = 0;

  // Laser: strobe spacing, shot IDs and strobes that never arrive
  bit                    laser_on = 0;
  int                    period_min = 100;
  int                    period_max = 200;
  longint unsigned       next_strobe = 0;
  longint unsigned       forced_strobes          [    $];
  logic            [7:0] next_id = '0;
  real                   skip_chance = 0.0;
  real                   repeat_chance = 0.0;
  real                   id_error_chance = 0.0;
  real                   lost_chance = 0.0;
  int                    fired_delay = 0;
  int                    shots_fired = 0;
  int                    strobes_lost = 0;

  // Plant returns of each shot, spread over the shot's cycles
  real                   echo_chance = 0.0;
  real                   interferer_chance = 0.0;
  int                    interferer_stamp = 4800;
  int                    interferer_width = 256;
  int                    background_count = 0;
  int                    raw_span = 2048 + 256;
  int                    tau_ns                  [Lanes];

  // Filler on every idle lane and cycle
  real                   fill_rate = 0.0;
  real                   parity_rate = 0.0;
  real                   early_share = 0.0;
  real                   boundary_share = 0.0;
  int                    sat_lane = -1;
  longint unsigned       sat_first = 0;

  // Events aimed at one edge and lane, with a stamp that may count from the shot's delay
  typedef struct {
    longint unsigned edge_index;
    int              lane;
    int              stamp;
    bit              after_delay;
  } aimed_event_t;
  aimed_event_t aimed_events[$];

  // Inputs change a quarter period after the falling edge, so the driver always sees what the
  // test thread changed at that edge, whatever order the simulator wakes the two in
  always @(negedge clk) begin
    #(DriveDelay);
    if (tdc != null) drive_inputs(edge_count);
    if (edge_count > edge_limit) $fatal(1, "watchdog: edge %0d reached", edge_count);
  end

  function automatic int random_stamp(int delay);
    real pick = drive_rng.uniform();
    int  stamp;
    if (pick < early_share && delay > 0) return drive_rng.below(8 * delay);
    if (pick < early_share + boundary_share) begin
      stamp = 8 * delay + drive_rng.below(5) - 2;
      return (stamp < 0) ? 0 : stamp;
    end
    return drive_rng.below(1 << TsW);
  endfunction

  function automatic bit is_forced(longint unsigned edge_index);
    foreach (forced_strobes[index]) begin
      if (forced_strobes[index] == edge_index) begin
        forced_strobes.delete(index);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [7:0] pick_id();
    real pick = drive_rng.uniform();
    logic [7:0] id = next_id;
    if (pick < skip_chance) id = next_id + 8'(1 + drive_rng.below(5));
    else if (pick < skip_chance + repeat_chance) id = next_id - 8'd1;
    else if (pick < skip_chance + repeat_chance + id_error_chance) id = 8'(drive_rng.below(256));
    next_id = id + 8'd1;
    return id;
  endfunction

  // Returns of one shot fired with the given delay, each lane's at random cycles of the shot
  function automatic void plan_shot(longint unsigned strobe_edge, int delay, int period);
    for (int lane = 0; lane < Lanes; lane++) begin
      int stamps [$];
      int offsets[$];
      if (plant_rng.chance(echo_chance)) begin
        stamps.push_back(8 * (delay + tau_ns[lane]) + plant_rng.below(16));
      end
      if (plant_rng.chance(interferer_chance)) begin
        stamps.push_back(interferer_stamp + plant_rng.below(interferer_width));
      end
      repeat (background_count) stamps.push_back(plant_rng.below(8 * raw_span));
      foreach (stamps[index]) offsets.push_back(plant_rng.below((period > 2) ? period - 1 : 1));
      offsets.sort();
      foreach (stamps[index]) begin
        int stamp = (stamps[index] > TIME_MAX) ? TIME_MAX : stamps[index];
        tdc.push(lane, strobe_edge + 64'(offsets[index]), stamp, plant_rng.chance(parity_rate));
      end
    end
  endfunction

  task automatic drive_inputs(longint unsigned edge_index);
    bit fire = 0;
    bit forced;
    logic [7:0] id;
    logic [Lanes-1:0] valid;
    logic [Lanes*TsW-1:0] stamps;
    logic [Lanes-1:0] parity;

    // Laser: the driver fires with the port value of the strobe's cycle
    strobe_in = 1'b0;
    id_in = 8'(drive_rng.next());
    forced = is_forced(edge_index);
    if (forced || (laser_on && edge_index >= next_strobe)) begin
      int period = period_min + drive_rng.below(period_max - period_min + 1);
      fired_delay = int'(code_delay);
      shots_fired++;
      id = pick_id();
      if (forced || !drive_rng.chance(lost_chance)) begin
        strobe_in = 1'b1;
        id_in = id;
        $fwrite(scene_fd, "strobe %0d %0d\n", edge_index, id);
      end else begin
        strobes_lost++;
      end
      if (!forced || edge_index >= next_strobe) next_strobe = edge_index + 64'(period);
      plan_shot(edge_index, fired_delay, period);
    end

    // Aimed events, then filler on the lanes left free
    for (int index = aimed_events.size() - 1; index >= 0; index--) begin
      if (aimed_events[index].edge_index == edge_index) begin
        int stamp = aimed_events[index].stamp;
        if (aimed_events[index].after_delay) stamp += 8 * fired_delay;
        tdc.push(aimed_events[index].lane, edge_index, stamp, 1'b0);
        aimed_events.delete(index);
      end
    end
    if (sat_lane >= 0 && tdc.next_free[sat_lane] <= edge_index) begin
      if (sat_first == 0) sat_first = edge_index;
      tdc.push(sat_lane, edge_index, 8 * 700 + drive_rng.below(800), 1'b0);
    end
    if (fill_rate > 0.0) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tdc.next_free[lane] > edge_index || !drive_rng.chance(fill_rate)) continue;
        tdc.push(lane, edge_index, random_stamp(fired_delay), drive_rng.chance(parity_rate));
      end
    end
    tdc.drive(edge_index, scene_fd, valid, stamps, parity);
    tdc_valid  = valid;
    tdc_time   = stamps;
    tdc_parity = parity;
  endtask

  // Outputs at kl_top's sampling edge, and the port values as they change
  bit                 reset_before = 1'b0;
  logic [DELAY_W-1:0] logged_delay = '0;
  logic               logged_irq = 1'b0;
  bit                 logged_once = 1'b0;
  bit                 logging = 1'b0;

  always @(posedge clk) begin
    if (strobe_in === 1'b1) $fwrite(scene_fd, "xcode %0d %0d\n", edge_count, code_delay);
    if (logging) begin
      if (reset_before && {evt_valid, evt_time, evt_parity, strobe_out, code_delay,
                           apb_bus.prdata, apb_bus.pready, apb_bus.pslverr, irq} !== '0) begin
        report_error($sformatf("an output is not low in reset at edge %0d", edge_count));
      end
      if ($isunknown({evt_valid, evt_time, evt_parity, strobe_out, code_delay, irq})) begin
        report_error($sformatf("an output is unknown at edge %0d", edge_count));
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (evt_valid[lane] === 1'b1) begin
          $fwrite(scene_fd, "xout %0d %0d %0d %0d\n", edge_count, lane, evt_time[lane*TsW+:TsW],
                  evt_parity[lane]);
        end else if (evt_time[lane*TsW+:TsW] !== '0 || evt_parity[lane] !== 1'b0) begin
          report_error($sformatf(
                       "lane %0d has no event but time %0d parity %0b at edge %0d",
                       lane,
                       evt_time[lane*TsW+:TsW],
                       evt_parity[lane],
                       edge_count
                       ));
        end
      end
      if (strobe_out === 1'b1) $fwrite(scene_fd, "xstrobe %0d %0d\n", edge_count, id_out);
      if (!logged_once || code_delay !== logged_delay)
        $fwrite(scene_fd, "xdelay %0d %0d\n", edge_count, code_delay);
      if (!logged_once || irq !== logged_irq) $fwrite(scene_fd, "xirq %0d %0d\n", edge_count, irq);
    end
    if (logging) begin
      logged_delay = code_delay;
      logged_irq   = irq;
      logged_once  = 1'b1;
    end
    logging      = logging || rst_n === 1'b0;
    reset_before = rst_n !== 1'b1;
  end

  // Register access through the shared APB master, logged for the model
  task automatic wait_edge(longint unsigned edge_index);
    while (edge_count < edge_index) @(negedge clk);
  endtask

  task automatic xc_write(logic [11:0] address, logic [31:0] data,
                          output longint unsigned done_edge);
    logic [31:0] unused;
    bit slverr;
    apb.transfer(1'b1, address, data, unused, slverr, done_edge);
    $fwrite(scene_fd, "xapb %0d %03h %08h f %0d\n", done_edge, address, data, slverr);
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data);
    longint unsigned done_edge;
    xc_write(address, data, done_edge);
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    longint unsigned done_edge;
    bit slverr;
    apb.transfer(1'b0, address, '0, data, slverr, done_edge);
    $fwrite(scene_fd, "xread %0d %03h %08h %0d\n", done_edge, address, data, slverr);
  endtask

  // An access driven by hand, for write strobes and protection values the master never uses
  task automatic raw_access(bit write, logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
                            logic [2:0] prot);
    longint unsigned done_edge;
    logic [31:0] read_data;
    logic slverr;
    @(negedge clk);
    apb_bus.psel = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = write;
    apb_bus.paddr = address;
    apb_bus.pwdata = data;
    apb_bus.pstrb = strobe;
    apb_bus.pprot = prot;
    @(negedge clk);
    apb_bus.penable = 1'b1;
    done_edge = edge_count;
    @(posedge clk);
    if (apb_bus.pready !== 1'b1) report_error($sformatf("APB wait state at edge %0d", done_edge));
    read_data = apb_bus.prdata;
    slverr = apb_bus.pslverr;

    // Logged at the next falling edge, since lines written at a rising edge would mix with the
    // monitor's in an order that each simulator picks
    @(negedge clk);
    apb.idle();
    if (write) begin
      $fwrite(scene_fd, "xapb %0d %03h %08h %01h %0d\n", done_edge, address, data, strobe, slverr);
    end else begin
      $fwrite(scene_fd, "xread %0d %03h %08h %0d\n", done_edge, address, read_data, slverr);
    end
  endtask

  // A write whose access phase ends at the given edge
  task automatic aim_write(longint unsigned done_at, logic [11:0] address, logic [31:0] data);
    longint unsigned done_edge;
    if (edge_count > done_at - 2) $fatal(1, "write aimed at edge %0d planned too late", done_at);
    wait_edge(done_at - 2);
    xc_write(address, data, done_edge);
    if (done_edge != done_at) $fatal(1, "write aimed at edge %0d ended at %0d", done_at, done_edge);
  endtask

  task automatic aim_read(longint unsigned done_at, logic [11:0] address);
    logic [31:0] data;
    if (edge_count > done_at - 2) $fatal(1, "read aimed at edge %0d planned too late", done_at);
    wait_edge(done_at - 2);
    read_reg(address, data);
  endtask

  // Register picks
  function automatic logic [11:0] any_address();
    int pick = rng.below(100);
    if (pick < 30) return 12'(4 * rng.below(13));
    if (pick < 55) return 12'(XC_FWD_BASE + 4 * rng.below(2 * Lanes));
    if (pick < 75) return 12'(XC_TABLE_BASE + 4 * rng.below(CODE_ENTRIES));
    if (pick < 85) return 12'(4 * rng.below(1024));
    if (pick < 92) return 12'(rng.below(4096));
    return 12'(XC_FWD_BASE + 4 * (2 * Lanes + rng.below(32)));
  endfunction

  function automatic logic [31:0] random_ctrl();
    logic [31:0] ctrl = '0;
    ctrl[CTRL_CODE_EN] = rng.chance(0.8);
    ctrl[CTRL_MON_EN] = rng.chance(0.7);
    ctrl[CTRL_SPAN_LO+:SPAN_W] = 4'(rng.below(16));
    ctrl[CTRL_SEQ_CLEAR] = rng.chance(0.15);
    ctrl[CTRL_STAT_CLEAR] = rng.chance(0.05);
    ctrl[31:10] = 22'(rng.next());
    ctrl[3:2] = 2'(rng.next());
    return ctrl;
  endfunction

  // Reserved bits set at random, so that a read shows they are dropped
  function automatic logic [31:0] random_mon_cfg(int window_max);
    logic [31:0] cfg = '0;
    cfg[7:0]   = 8'(rng.below(window_max + 1));
    cfg[15:8]  = 8'(rng.below(256));
    cfg[27:16] = 12'(rng.chance(0.2) ? rng.below(4096) : rng.below(64));
    cfg[31:28] = 4'(rng.next());
    return cfg;
  endfunction

  task automatic random_write();
    int pick = rng.below(100);
    if (pick < 25) write_reg(XC_CTRL, random_ctrl());
    else if (pick < 55)
      write_reg(12'(XC_TABLE_BASE + 4 * rng.below(CODE_ENTRIES)), 32'(rng.next()));
    else if (pick < 65) write_reg(XC_IRQ_STATUS, 32'(rng.next()));
    else if (pick < 75) write_reg(XC_IRQ_ENABLE, 32'(rng.next()));
    else if (pick < 85) write_reg(XC_MON_CFG, random_mon_cfg(8));
    else write_reg(any_address(), 32'(rng.next()));
  endtask

  task automatic random_read();
    logic [31:0] data;
    read_reg(any_address(), data);
  endtask

  // Lets traffic run, with register accesses in between
  task automatic run_for(int cycles, real read_chance, real write_chance);
    longint unsigned stop_edge = edge_count + 64'(cycles);
    while (edge_count < stop_edge) begin
      if (rng.chance(read_chance)) random_read();
      else if (rng.chance(write_chance)) random_write();
      else @(negedge clk);
    end
  endtask

  task automatic read_all();
    logic [31:0] data;
    for (int offset = 0; offset <= 'h30; offset += 4) read_reg(12'(offset), data);
    for (int lane = 0; lane < 2 * Lanes; lane++) read_reg(12'(XC_FWD_BASE + 4 * lane), data);
  endtask

  task automatic load_table(int first, int count);
    for (int entry = first; entry < first + count; entry++) begin
      write_reg(12'(XC_TABLE_BASE + 4 * (entry % CODE_ENTRIES)), 32'(rng.below(1 << DELAY_W)));
    end
  endtask

  function automatic logic [31:0] ctrl_value(bit code_en, bit mon_en, int span);
    logic [31:0] ctrl = '0;
    ctrl[CTRL_CODE_EN] = code_en;
    ctrl[CTRL_MON_EN] = mon_en;
    ctrl[CTRL_SPAN_LO+:SPAN_W] = 4'(span);
    return ctrl;
  endfunction

  function automatic void start_laser(int low, int high);
    period_min = low;
    period_max = high;
    next_strobe = edge_count + 64'(4 + rng.below(8));
    laser_on = 1;
  endfunction

  function automatic void new_targets(int span);
    raw_span = 2048 + (1 << ((span > 10) ? 10 : span));
    foreach (tau_ns[lane]) tau_ns[lane] = 20 + rng.below(1900);
  endfunction

  // Reset of kl_xcorr alone. kind 1: an access whose setup phase is at the first edge out of
  // reset. kind 2: an access phase already under way when reset ends.
  task automatic reset_dut(int hold, int kind);
    longint unsigned first;
    longint unsigned last;
    longint unsigned done_edge;
    logic [31:0] read_data;
    logic slverr;
    bit write = rng.chance(0.5);
    logic [11:0] address = write ? XC_CTRL : any_address();
    logic [31:0] data = write ? ctrl_value(1, 1, 8) : '0;

    @(negedge clk);
    first = edge_count;
    last  = first + 64'(hold - 1);
    rst_n = 1'b0;
    $fwrite(scene_fd, "xreset %0d %0d\n", first, last);

    if (kind == 2) begin
      // Setup phase in reset, access phase from the last reset edge on
      if (hold > 1) wait_edge(last - 1);
      apb_bus.psel = 1'b1;
      apb_bus.penable = 1'b0;
      apb_bus.pwrite = write;
      apb_bus.paddr = address;
      apb_bus.pwdata = data;
      apb_bus.pstrb = write ? 4'hf : 4'h0;
      apb_bus.pprot = '0;
      if (hold == 1) begin
        // setup at the one reset edge, access phase at the first edge out of it
        @(negedge clk);
        rst_n = 1'b1;
        apb_bus.penable = 1'b1;
      end else begin
        @(negedge clk);
        apb_bus.penable = 1'b1;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (edge_count != last + 1)
        $fatal(1, "reset ends at edge %0d, not %0d", edge_count, last + 1);
      while (1) begin
        done_edge = edge_count;
        @(posedge clk);
        if (apb_bus.pready === 1'b1) break;
        if (done_edge > last + 3) $fatal(1, "access across the reset end never completed");
        @(negedge clk);
      end
      if (done_edge != last + 2) begin
        report_error($sformatf(
                     "access phase spanning the reset end completed at edge %0d, not %0d",
                     done_edge,
                     last + 2
                     ));
      end
    end else begin
      wait_edge(last);
      @(negedge clk);
      rst_n = 1'b1;
      if (kind == 1) begin
        apb_bus.psel = 1'b1;
        apb_bus.penable = 1'b0;
        apb_bus.pwrite = write;
        apb_bus.paddr = address;
        apb_bus.pwdata = data;
        apb_bus.pstrb = write ? 4'hf : 4'h0;
        apb_bus.pprot = '0;
        @(negedge clk);
        apb_bus.penable = 1'b1;
        done_edge = edge_count;
        @(posedge clk);
        if (apb_bus.pready !== 1'b1) begin
          report_error("pready low for a setup phase at the first edge after reset");
        end
        if (done_edge != last + 2) $fatal(1, "first access ended at edge %0d", done_edge);
      end
    end
    if (kind != 0) begin
      read_data = apb_bus.prdata;
      slverr = apb_bus.pslverr;
      @(negedge clk);
      apb.idle();
      if (write) begin
        $fwrite(scene_fd, "xapb %0d %03h %08h f %0d\n", done_edge, address, data, slverr);
      end else begin
        $fwrite(scene_fd, "xread %0d %03h %08h %0d\n", done_edge, address, read_data, slverr);
      end
    end
  endtask

  // Tests
  `include "kl_xc_tests.svh"

  task automatic finish_test();
    laser_on  = 0;
    fill_rate = 0.0;
    while (!tdc.idle() || forced_strobes.size() != 0 || aimed_events.size() != 0) @(negedge clk);
    wait_edge(edge_count + 64'(DrainEdges));
    read_all();
    wait_edge(edge_count + 64'(DrainEdges));
    $fwrite(scene_fd, "end %0d\n", edge_count - 1);
    $display("kl_xc_tb: test %s seed %0d: %0d events, %0d shots fired, %0d strobes lost",
             test_name, seed, tdc.events_sent, shots_fired, strobes_lost);
  endtask

  initial begin
    string scene_name;

    rst_n = 1'b0;
    tdc_valid = '0;
    tdc_time = '0;
    tdc_parity = '0;
    strobe_in = 1'b0;
    id_in = '0;

    scene_name = "scene.txt";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scene=%s", scene_name));
    scene_fd  = $fopen(scene_name, "w");
    master_fd = $fopen({scene_name, ".master"}, "w");
    if (scene_fd == 0 || master_fd == 0) $fatal(1, "cannot open the output files");

    // The master logs in kl_top's format, so its own file is kept apart from the scene
    rng = new(64'(seed));
    plant_rng = rng.fork_stream();
    apb = new(apb_bus, master_fd);
    apb.idle();
    tdc = new(rng.fork_stream());
    drive_rng = rng.fork_stream();
    foreach (tau_ns[lane]) tau_ns[lane] = 20 + rng.below(1900);

    $fwrite(scene_fd, "seed %0d\n", seed);
    $fwrite(scene_fd, "test %s\n", test_name);
    $fwrite(scene_fd, "xreset 0 %0d\n", ResetEdges - 1);
    wait_edge(64'(ResetEdges));
    rst_n = 1'b1;
    wait_edge(64'(ResetEdges + 2));

    run_test(test_name);
    finish_test();

    $fclose(scene_fd);
    $fclose(master_fd);
    if (error_count == 0) begin
      $display("kl_xc_tb: PASS test %s seed %0d at edge %0d", test_name, seed, edge_count);
    end else begin
      $display("kl_xc_tb: FAIL test %s seed %0d with %0d errors", test_name, seed, error_count);
    end
    $finish;
  end

endmodule
