// Testbench of kl_sched on the mirror and laser plant, checked against the reference model
module kl_sc_tb;
  import kl_sc_pkg::*;
  import kl_tb_pkg::*;
  import kl_sc_plant_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam int ResetEdges = 8;
  localparam int DrainEdges = 600;
  localparam logic [11:0] ScLandingLead = 12'h068;
  localparam int LandingLeadReset = 32;

  // Clock, reset and edge count. The clock starts low without a falling edge at time 0.
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned edge_count = 0;
  longint unsigned edge_limit = 64'd2_000_000;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Design
  kl_sc_plant_if plant_bus ();
  kl_tb_apb_if apb_bus (.clk(clk));

  logic            strobe;
  logic [ID_W-1:0] shot_id;
  logic            fire;
  logic            arm;
  logic            irq;

  assign apb_bus.rst_n = rst_n;
  assign apb_bus.edge_count = edge_count;

  kl_sched u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mirror_sense_i(plant_bus.sense),
      .mirror_ok_i   (plant_bus.ok),
      .emit_toggle_i (plant_bus.toggle),
      .shot_strobe_o (strobe),
      .shot_id_o     (shot_id),
      .fire_o        (fire),
      .laser_arm_o   (arm),
      .psel_i        (apb_bus.psel),
      .penable_i     (apb_bus.penable),
      .pwrite_i      (apb_bus.pwrite),
      .paddr_i       (apb_bus.paddr),
      .pwdata_i      (apb_bus.pwdata),
      .pstrb_i       (apb_bus.pstrb),
      .pprot_i       (apb_bus.pprot),
      .prdata_o      (apb_bus.prdata),
      .pready_o      (apb_bus.pready),
      .pslverr_o     (apb_bus.pslverr),
      .irq_o         (irq)
  );

  // Plant. The test thread draws from rng, the plant's parts from streams of their own.
  kl_rng          rng;
  kl_sc_mirror    mirror;
  kl_sc_laser     laser;
  kl_sc_meter     meter;
  kl_sc_code_stub code;

  string          test_name = "lock";
  int unsigned    seed = 1;
  int             scene_fd = 0;

  // Settings as written, and what the bench believes of the block's state
  typedef struct {
    int t_min;
    int t_max;
    int t_jump;
    int duty_tol;
    int edge_timeout;
    int blank;
    int lock_periods;
    int offset;
    int slot_min;
    int frame_shots;
    int emit_window;
    int landing_window;
    int pulse_energy;
    int refill_period;
    int region_cap;
    int region_refill;
    int global_cap;
    int global_refill;
    int landing_lead;
  } sched_setup_t;

  sched_setup_t   written;
  bit             enabled = 0;
  longint         enable_edge = -1;
  kl_sc_table     banks[2];
  int             active_bank = 0;
  logic    [31:0] held_lo = '0;
  int             seg_readable = 0;

  // Scene file: inputs and reset as sampled at each edge, outputs after it, APB accesses at the
  // edge that ended them
  typedef struct {
    longint      edge_index;
    bit          write;
    logic [11:0] address;
    logic [31:0] wdata;
    logic [3:0]  strobe;
    logic [31:0] rdata;
    bit          slverr;
  } apb_record_t;

  typedef struct {
    longint edge_index;
    int     id;
    bit     fire;
    bit     arm;
  } strobe_record_t;

  apb_record_t    apb_log[$];
  strobe_record_t strobes[$];
  longint         arm_edges[$];
  bit             arm_levels[$];
  longint         last_strobe = -1;
  int             fired_count = 0;
  int             group_size = 0;
  int             group_fill = 0;

  logic           rst_seen;
  logic    [ 2:0] in_seen;
  longint         seen_edge = 0;
  bit             logging = 0;
  bit             logged_once = 0;
  logic           logged_rst;
  logic    [ 2:0] logged_in;
  logic    [11:0] logged_out;
  bit             reset_ever = 0;

  // Levels as the design's first flops sample them. The plant changes them a quarter cycle before
  // the edge and the bench drives reset at the falling edge, so none changes at this edge.
  always @(posedge clk) begin
    seen_edge = longint'(edge_count);
    rst_seen = rst_n;
    in_seen = {plant_bus.sense, plant_bus.ok, plant_bus.toggle};
  end

  // Outputs at the falling edge, which is half a cycle after the design's flops changed
  always @(negedge clk) begin
    if (logging) monitor_edge(seen_edge);
    if (edge_count > edge_limit) $fatal(1, "watchdog: edge %0d reached", edge_count);
  end

  task automatic monitor_edge(longint edge_index);
    logic [11:0] outputs = {strobe, shot_id, fire, arm, irq};

    if (!logged_once || rst_seen !== logged_rst) begin
      $fwrite(scene_fd, "rst %0d %0d\n", edge_index, rst_seen);
    end
    if (!logged_once || in_seen !== logged_in) begin
      $fwrite(scene_fd, "in %0d %0d %0d %0d\n", edge_index, in_seen[2], in_seen[1], in_seen[0]);
    end
    while (apb_log.size() > 0 && apb_log[0].edge_index <= edge_index) begin
      apb_record_t record = apb_log.pop_front();
      $fwrite(scene_fd, "apb %0d %0d %03h %08h %01h %08h %0d\n", record.edge_index, record.write,
              record.address, record.wdata, record.strobe, record.rdata, record.slverr);
    end
    if (!logged_once || outputs !== logged_out) begin
      $fwrite(scene_fd, "out %0d %0d %0d %0d %0d %0d\n", edge_index, strobe, shot_id, fire, arm,
              irq);
    end
    logged_once = 1;
    logged_rst = rst_seen;
    logged_in = in_seen;
    logged_out = outputs;

    // Port rules that hold whatever the settings
    if (rst_seen === 1'b0) begin
      reset_ever = 1;
      last_strobe = -1;
      group_fill = 0;
      meter.note_reset(edge_index);
      if ({outputs, apb_bus.prdata, apb_bus.pready, apb_bus.pslverr} !== '0) begin
        report_error($sformatf("an output is not low after reset edge %0d", edge_index));
      end
    end
    if (reset_ever && $isunknown({outputs, apb_bus.pready})) begin
      report_error($sformatf("an output is unknown after edge %0d", edge_index));
    end
    if (strobe !== 1'b1 && (shot_id !== '0 || fire !== 1'b0)) begin
      report_error($sformatf("shot ID %0d or fire %0b without a strobe after edge %0d", shot_id,
                             fire, edge_index));
    end
    if (arm_levels.size() == 0 || arm_levels[$] !== arm) begin
      arm_edges.push_back(edge_index);
      arm_levels.push_back(arm);
    end
    meter.last_edge = edge_index;

    if (strobe === 1'b1) begin
      if (last_strobe >= 0 && edge_index - last_strobe < SLOT_MIN_FLOOR) begin
        report_error($sformatf("strobes at edges %0d and %0d, closer than %0d", last_strobe,
                               edge_index, SLOT_MIN_FLOOR));
      end
      last_strobe = edge_index;
      strobes.push_back('{edge_index: edge_index, id: int'(shot_id), fire: fire, arm: arm});
      fired_count += (fire === 1'b1);

      // Group position, for stimulus that must meet a partly filled group
      if (group_fill == 0) group_size = (written.frame_shots == 0) ? 1 : written.frame_shots;
      group_fill = (group_fill + 1 >= group_size) ? 0 : group_fill + 1;
      laser.shot(edge_index, fire, arm, code.next_delay());
    end
  endtask

  // APB requester. Each access is logged at the edge that ended it and passed to the bookkeeping
  // of settings.
  task automatic apb_idle();
    apb_bus.psel = 1'b0;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = 1'b0;
    apb_bus.paddr = '0;
    apb_bus.pwdata = '0;
    apb_bus.pstrb = '0;
    apb_bus.pprot = '0;
  endtask

  task automatic access(bit write, logic [11:0] address, logic [31:0] wdata, logic [3:0] strb,
                        logic [2:0] prot, output logic [31:0] rdata, output bit slverr,
                        output longint done_edge);
    int waits = 0;
    @(negedge clk);
    apb_bus.psel = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite = write;
    apb_bus.paddr = address;
    apb_bus.pwdata = wdata;
    apb_bus.pstrb = strb;
    apb_bus.pprot = prot;
    @(negedge clk);
    apb_bus.penable = 1'b1;
    access_phase(write, address, wdata, strb, rdata, slverr, done_edge);
  endtask

  // From the first edge of the access phase to its end. pready may be low only at an edge that
  // follows a reset edge.
  task automatic access_phase(bit write, logic [11:0] address, logic [31:0] wdata,
                              logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                              output longint done_edge);
    int waits = 0;
    forever begin
      bit waited_reset = (rst_seen === 1'b0);
      done_edge = longint'(edge_count);
      @(posedge clk);
      if (apb_bus.pready === 1'b1) break;
      if (!waited_reset) begin
        report_error($sformatf("APB wait state at edge %0d (address %03h)", done_edge, address));
      end
      if (++waits > 32) $fatal(1, "APB access at %03h never completed", address);
      @(negedge clk);
    end
    rdata = apb_bus.prdata;
    slverr = apb_bus.pslverr;
    if ($isunknown(slverr) || $isunknown(rdata)) begin
      report_error($sformatf("APB response with unknown bits at edge %0d (address %03h)",
                             done_edge, address));
    end
    apb_log.push_back('{edge_index: done_edge, write: write, address: address, wdata: wdata,
                        strobe: strb, rdata: rdata, slverr: slverr});
    if (write && strb == 4'hf) note_write(done_edge, address, wdata);
    @(negedge clk);
    apb_idle();
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    longint done_edge;
    access(1'b1, address, data, 4'hf, 3'b000, unused, slverr, done_edge);
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    bit slverr;
    longint done_edge;
    access(1'b0, address, '0, 4'h0, 3'b000, data, slverr, done_edge);
  endtask

  task automatic wait_edge(longint edge_index);
    while (longint'(edge_count) < edge_index) @(negedge clk);
  endtask

  task automatic wait_cycles(longint cycles);
    wait_edge(longint'(edge_count) + cycles);
  endtask

  // An access whose access phase ends at the given edge
  task automatic aim_write(longint done_at, logic [11:0] address, logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    longint done_edge;
    if (longint'(edge_count) > done_at - 2) begin
      $fatal(1, "write aimed at edge %0d planned too late", done_at);
    end
    wait_edge(done_at - 2);
    access(1'b1, address, data, 4'hf, 3'b000, unused, slverr, done_edge);
    if (done_edge != done_at) $fatal(1, "write aimed at edge %0d ended at %0d", done_at, done_edge);
  endtask

  task automatic aim_read(longint done_at, logic [11:0] address);
    logic [31:0] data;
    bit slverr;
    longint done_edge;
    if (longint'(edge_count) > done_at - 2) begin
      $fatal(1, "read aimed at edge %0d planned too late", done_at);
    end
    wait_edge(done_at - 2);
    access(1'b0, address, '0, 4'h0, 3'b000, data, slverr, done_edge);
  endtask

  // Bookkeeping of a write with every byte strobe, taken or refused: the meter keeps the largest
  // value a setting may have, so a write that the design wrongly refused only loosens its check
  function automatic longint settle_edge(longint first);
    kl_sc_crossing_t crossing;
    if (!enabled) return first + 1;
    if (mirror.rising_after(first - 2, crossing) < 0) return EDGE_NEVER;
    return crossing.first_edge + 2 + 2;
  endfunction

  function automatic void note_write(longint done_edge, logic [11:0] address, logic [31:0] data);
    int index = int'(address[10:3]);
    case (address)
      SC_CTRL: begin
        if (data[CTRL_SWAP]) swap_belief(done_edge);
        if (data[CTRL_ENABLE] && !enabled) enable_edge = done_edge;
        enabled = data[CTRL_ENABLE];
      end
      SC_T_MIN: written.t_min = int'(data[26:0]);
      SC_T_MAX: written.t_max = int'(data[26:0]);
      SC_T_JUMP: written.t_jump = int'(data[26:0]);
      SC_DUTY_TOL: written.duty_tol = int'(data[26:0]);
      SC_EDGE_TIMEOUT: written.edge_timeout = int'(data[26:0]);
      SC_TRACK: begin
        written.blank = int'(data[15:0]);
        written.lock_periods = int'(data[23:16]);
      end
      SC_OFFSET: written.offset = int'($signed(data[15:0]));
      SC_SLOT_MIN: written.slot_min = int'(data[15:0]);
      SC_FRAME_SHOTS: written.frame_shots = int'(data[8:0]);
      SC_WINDOWS: begin
        written.emit_window = int'(data[11:0]);
        written.landing_window = int'(data[27:16]);
      end
      SC_PULSE_ENERGY: begin
        if (enabled) $fatal(1, "PULSE_ENERGY written while enabled");
        written.pulse_energy = int'(data[15:0]);
      end
      SC_REFILL_PERIOD: begin
        // The meter follows the tick counter exactly, so the period only changes while Off
        if (enabled) $fatal(1, "REFILL_PERIOD written while enabled");
        written.refill_period = int'(data[23:0]);
        meter.note_refill_period(done_edge, longint'(data[23:0]));
      end
      SC_REGION_CAP: begin
        written.region_cap = int'(data[23:0]);
        meter.note_setting(SET_REGION_CAP, done_edge, settle_edge(done_edge), longint'(data[23:0]));
      end
      SC_REGION_REFILL: begin
        written.region_refill = int'(data[23:0]);
        meter.note_setting(SET_REGION_REFILL, done_edge, settle_edge(done_edge),
                           longint'(data[23:0]));
      end
      SC_GLOBAL_CAP: begin
        written.global_cap = int'(data[23:0]);
        meter.note_setting(SET_GLOBAL_CAP, done_edge, settle_edge(done_edge), longint'(data[23:0]));
      end
      SC_GLOBAL_REFILL: begin
        written.global_refill = int'(data[23:0]);
        meter.note_setting(SET_GLOBAL_REFILL, done_edge, settle_edge(done_edge),
                           longint'(data[23:0]));
      end
      ScLandingLead: written.landing_lead = int'(data[11:0]);
      default: begin
        if (address >= SC_SEG_BASE && !address[2]) held_lo = data;
        if (address >= SC_SEG_BASE && address[2]) seg_written(index, held_lo, data);
      end
    endcase
  endfunction

  // The entry lands in the bank that is idle before the write's edge
  function automatic void seg_written(int index, logic [31:0] lo_word, logic [31:0] hi_word);
    kl_sc_table idle = banks[1-active_bank];
    kl_sc_segment_t segment;
    segment.start = longint'(lo_word[23:0]);
    segment.region = int'(lo_word[29:24]);
    segment.fire = lo_word[30];
    segment.step = longint'(hi_word[23:0]);
    while (idle.segments.size() <= index) idle.segments.push_back(segment);
    idle.segments[index] = segment;
    if (lo_word[31]) while (idle.segments.size() > index + 1) void'(idle.segments.pop_back());
  endfunction

  // A swap while Off takes effect at once. Otherwise the tests keep the regions of both banks
  // alike, so that the meter's map is right whenever the swap lands.
  function automatic void swap_belief(longint done_edge);
    if (enabled && !banks[0].same_regions(banks[1])) begin
      $fatal(1, "swap requested at edge %0d while enabled with banks of different regions",
             done_edge);
    end
    active_bank = 1 - active_bank;
    meter.map = banks[active_bank];
  endfunction

  function automatic kl_sc_table active_table();
    return banks[active_bank];
  endfunction

  function automatic void reset_beliefs();
    written.t_min = 0;
    written.t_max = int'(PERIOD_MAX);
    written.t_jump = int'(PERIOD_MAX);
    written.duty_tol = int'(PERIOD_MAX);
    written.edge_timeout = int'(PERIOD_MAX);
    written.blank = int'(BLANK_RESET);
    written.lock_periods = int'(LOCK_PERIODS_RESET);
    written.offset = 0;
    written.slot_min = int'(SLOT_MIN_RESET);
    written.frame_shots = int'(FRAME_SHOTS_RESET);
    written.emit_window = int'(EMIT_WINDOW_RESET);
    written.landing_window = int'(LANDING_WINDOW_RESET);
    written.pulse_energy = int'(PULSE_ENERGY_RESET);
    written.refill_period = int'(REFILL_PERIOD_RESET);
    written.region_cap = 0;
    written.region_refill = 0;
    written.global_cap = 0;
    written.global_refill = 0;
    written.landing_lead = LandingLeadReset;
    enabled = 0;
    active_bank = 0;
    meter.map = banks[0];
  endfunction

  // Reset of kl_sched alone. kind 1: an access whose setup phase is at the first edge out of
  // reset. kind 2: an access phase already under way when reset ends.
  task automatic reset_block(int hold, int kind, bit write, logic [11:0] address,
                             logic [31:0] data);
    longint first;
    longint last;
    longint done_edge;
    logic [31:0] read_data;
    bit slverr;

    @(negedge clk);
    first = longint'(edge_count);
    last = first + longint'(hold - 1);
    rst_n = 1'b0;
    reset_beliefs();
    if (kind == 2) begin
      if (hold > 1) wait_edge(last - 1);
      apb_bus.psel = 1'b1;
      apb_bus.penable = 1'b0;
      apb_bus.pwrite = write;
      apb_bus.paddr = address;
      apb_bus.pwdata = write ? data : '0;
      apb_bus.pstrb = write ? 4'hf : 4'h0;
      apb_bus.pprot = 3'(rng.below(8));
      if (hold == 1) begin
        // Setup phase at the one reset edge, access phase at the first edge out of it
        @(negedge clk);
        rst_n = 1'b1;
        apb_bus.penable = 1'b1;
      end else begin
        @(negedge clk);
        apb_bus.penable = 1'b1;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (longint'(edge_count) != last + 1) begin
        $fatal(1, "reset ends at edge %0d, not %0d", edge_count, last + 1);
      end
      access_phase(write, address, data, write ? 4'hf : 4'h0, read_data, slverr, done_edge);
      if (done_edge != last + 2) begin
        report_error($sformatf("access phase across the end of reset completed at edge %0d, not %0d",
                               done_edge, last + 2));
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
        apb_bus.pwdata = write ? data : '0;
        apb_bus.pstrb = write ? 4'hf : 4'h0;
        apb_bus.pprot = 3'(rng.below(8));
        @(negedge clk);
        apb_bus.penable = 1'b1;
        access_phase(write, address, data, write ? 4'hf : 4'h0, read_data, slverr, done_edge);
        if (done_edge != last + 2) begin
          report_error($sformatf("access set up at the first edge after reset ended at %0d",
                                 done_edge));
        end
      end
    end
  endtask

  // Tests
  `include "kl_sc_tests.svh"

  task automatic finish_test();
    longint last_edge;
    int     violations;
    int     region;
    longint slack;
    longint slack_edge;

    wait_cycles(DrainEdges);
    read_all();
    wait_cycles(16);
    @(posedge clk);
    last_edge = longint'(edge_count) - 1;
    logging = 0;
    $fwrite(scene_fd, "end %0d\n", last_edge);
    meter.last_edge = last_edge;

    violations = meter.check();
    slack = meter.least_slack(region, slack_edge);
    if (slack == EDGE_NEVER) begin
      $display("kl_sc_tb: energy bound: %0d slot pulses, %0d other pulses, %0d violations",
               meter.slot_pulses(), laser.extras, violations);
    end else begin
      $display(
          "kl_sc_tb: energy bound: %0d slot pulses, %0d other pulses, %0d violations, least slack %0d units (%s at edge %0d)",
          meter.slot_pulses(), laser.extras, violations, slack,
          (region == FIELD) ? "field" : $sformatf("region %0d", region), slack_edge);
    end
    $display("kl_sc_tb: test %s seed %0d: %0d strobes, %0d fired, %0d pulses, %0d missing, %0d extra",
             test_name, seed, strobes.size(), fired_count, laser.emitted, laser.missing,
             laser.extras);
  endtask

  initial begin
    automatic string scene_name = "scene.txt";

    rst_n = 1'b0;
    apb_idle();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scene=%s", scene_name));
    void'($value$plusargs("probe=%s", probe));
    scene_fd = $fopen(scene_name, "w");
    if (scene_fd == 0) $fatal(1, "cannot open %s", scene_name);

    rng = new(64'(seed));
    mirror = new(plant_bus, rng.fork_stream());
    meter = new(mirror);
    laser = new(plant_bus, rng.fork_stream(), meter);
    code = new(rng.fork_stream());
    banks[0] = new();
    banks[1] = new();
    reset_beliefs();

    // The mirror rests until the test starts it, and every input is driven before edge 0
    plant_bus.sense = 1'b0;
    plant_bus.ok = 1'b1;
    laser.start();

    $fwrite(scene_fd, "cfg seed %0d\n", seed);
    $fwrite(scene_fd, "cfg test %s\n", test_name);
    if (probe != "") $fwrite(scene_fd, "cfg probe %s\n", probe);
    logging = 1;
    wait_edge(ResetEdges);
    rst_n = 1'b1;
    wait_edge(ResetEdges + 2);

    run_test(test_name);
    finish_test();

    $fclose(scene_fd);
    if (error_count == 0) begin
      $display("kl_sc_tb: PASS test %s seed %0d at edge %0d", test_name, seed, edge_count);
    end else begin
      $display("kl_sc_tb: FAIL test %s seed %0d with %0d errors", test_name, seed, error_count);
    end
    $finish;
  end

endmodule
