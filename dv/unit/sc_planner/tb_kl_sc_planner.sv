// Slot planner testbench: stimulus and expected events from gen.py, and the edge multiplier alone

module tb_kl_sc_planner;
  import kl_sc_pkg::*;

  localparam int Columns = 37;
  localparam int ReportLimit = 20;
  localparam int MultEdges = 6;
  localparam logic [TIME_W-1:0] PermitMix = 32'd2654435761;

  // Columns of an expected line, as gen.py writes them
  localparam int ColEdge = 0;
  localparam int ColStrobe = 1;
  localparam int ColFill = 4;
  localparam int ColPush = 9;
  localparam int ColStatus = 11;
  localparam int ColRegion = 23;
  localparam int ColEntry = 27;
  localparam int ColRead = 34;

  typedef longint line_t[Columns];

  typedef struct {
    logic signed [OFFSET_W-1:0] offset;
    logic [SLOT_MIN_W-1:0]      slot_min;
    logic [SHOTS_W-1:0]         frame_shots;
    logic [WINDOW_W-1:0]        landing_window;
    logic [WINDOW_W-1:0]        landing_lead;
  } settings_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  kl_sc_cfg_if u_cfg_if ();
  kl_sc_track_if u_track_if ();
  kl_sc_slot_if u_slot_if ();
  kl_sc_stat_if u_stat_if ();
  kl_sc_table_if u_table_if ();

  logic shot_strobe;
  logic [ID_W-1:0] shot_id;
  logic fire;

  kl_sc_planner u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (u_cfg_if),
      .track        (u_track_if),
      .slot         (u_slot_if),
      .stat         (u_stat_if),
      .table_port   (u_table_if),
      .shot_strobe_o(shot_strobe),
      .shot_id_o    (shot_id),
      .fire_o       (fire)
  );

  // Stimulus by edge
  longint rise_period[longint];
  int state_at[longint];
  settings_t settings_at[longint];
  bit swap_at[longint];
  bit pop_at[longint];
  int read_at[longint];
  int write_index_at[longint];
  logic [SEG_W-1:0] write_word_at[longint];
  longint finish;
  line_t expected[$];

  int errors = 0;
  int compared = 0;
  int events_seen = 0;
  int edge_skips_completing = 0;
  int edge_skips_spacing = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= ReportLimit) begin
      $error("%s", what);
    end
  endfunction

  function automatic string path(string name);
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      outdir = ".";
    end
    return {outdir, "/", name};
  endfunction

  task automatic read_stim();
    int file;
    string text;
    string kind;
    longint edge_number;
    longint a;
    longint b;
    longint c;
    longint d;
    longint e;
    int fields;
    file = $fopen(path("stim.txt"), "r");
    if (file == 0) begin
      $fatal(1, "no stim.txt");
    end
    while ($fgets(
        text, file
    )) begin
      fields = $sscanf(text, "%d %s %d %d %d %d %d", edge_number, kind, a, b, c, d, e);
      if (fields < 2) begin
        continue;
      end
      case (kind)
        "rise": begin
          rise_period[edge_number] = a;
          if (b >= 0) begin
            state_at[edge_number] = int'(b);
          end
        end
        "state": state_at[edge_number] = int'(a);
        "cfg": begin
          settings_at[edge_number].offset = OFFSET_W'(a);
          settings_at[edge_number].slot_min = SLOT_MIN_W'(b);
          settings_at[edge_number].frame_shots = SHOTS_W'(c);
          settings_at[edge_number].landing_window = WINDOW_W'(d);
          settings_at[edge_number].landing_lead = WINDOW_W'(e);
          if (fields != 7) begin
            $fatal(1, "stim.txt: %s", text);
          end
        end
        "swap":  swap_at[edge_number] = 1'b1;
        "pop":   pop_at[edge_number] = 1'b1;
        "read":  read_at[edge_number] = int'(a);
        "write": begin
          write_index_at[edge_number] = int'(a);
          write_word_at[edge_number]  = {b[31:0], c[31:0]};
        end
        "end":   finish = edge_number;
        default: $fatal(1, "stim.txt: %s", text);
      endcase
    end
    $fclose(file);
  endtask

  task automatic read_expected();
    int file;
    string text;
    line_t row;
    int code;
    file = $fopen(path("expect.txt"), "r");
    if (file == 0) begin
      $fatal(1, "no expect.txt");
    end
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%d", row[0]);
      if (code != 1) begin
        break;
      end
      for (int i = 1; i < Columns; i++) begin
        code = $fscanf(file, "%d", row[i]);
      end
      expected.push_back(row);
    end
    $fclose(file);
  endtask

  function automatic string show(line_t row);
    string text = "";
    for (int i = 0; i < Columns; i++) begin
      text = {text, $sformatf(" %0d", row[i])};
    end
    return text;
  endfunction

  // Multiplier alone, against gen.py's products
  logic [PHASE_W:0] mult_phase;
  logic [PERIOD_W-1:0] mult_period;
  logic [TIME_W-1:0] mult_base;
  logic [TIME_W-1:0] mult_edge;
  int mult_checked = 0;
  bit mult_done = 1'b0;

  kl_sc_edge_mult u_mult (
      .clk      (clk),
      .phase    (mult_phase),
      .period   (mult_period),
      .base     (mult_base),
      .edge_time(mult_edge)
  );

  initial begin
    int file;
    int code;
    logic [31:0] phase;
    logic [31:0] period;
    logic [31:0] base;
    logic [31:0] result;
    file = $fopen(path("mult.txt"), "r");
    if (file == 0) begin
      $fatal(1, "no mult.txt");
    end
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%h %h %h %h", phase, period, base, result);
      if (code != 4) begin
        break;
      end
      @(negedge clk);
      mult_phase  = phase[PHASE_W:0];
      mult_period = period[PERIOD_W-1:0];
      mult_base   = base;
      repeat (MultEdges) @(negedge clk);
      if (mult_edge !== result) begin
        fail($sformatf(
             "multiplier: phase %h period %h base %h gives %h, expected %h",
             phase,
             period,
             base,
             mult_edge,
             result
             ));
      end
      mult_checked++;
    end
    $fclose(file);
    mult_done = 1'b1;
  end

  // Planner
  lock_state_e state;
  settings_t settings;
  logic [GROUP_W-1:0] period_count;

  // Pulses of the edge before, and the status after it
  line_t pending;
  bit pending_read;
  line_t status_before;
  bit first_line;
  int next_expected;

  function automatic logic permit(longint edge_number);
    logic [TIME_W-1:0] mixed;
    mixed = TIME_W'(edge_number) * PermitMix;
    return mixed[18:16] != '0;
  endfunction

  task automatic drive(longint edge_number);
    if (settings_at.exists(edge_number - 1)) begin
      settings = settings_at[edge_number-1];
    end
    u_cfg_if.active.offset = settings.offset;
    u_cfg_if.active.slot_min = settings.slot_min;
    u_cfg_if.active.frame_shots = settings.frame_shots;
    u_cfg_if.active.landing_window = settings.landing_window;
    u_cfg_if.active.landing_lead = settings.landing_lead;
    u_cfg_if.swap = swap_at.exists(edge_number);
    u_cfg_if.log_pop = pop_at.exists(edge_number);

    u_track_if.state_q = state;
    u_track_if.state_d = state_at.exists(edge_number) ? lock_state_e'(state_at[edge_number]) :
        state;
    u_track_if.rise = rise_period.exists(edge_number);
    u_track_if.period_d = rise_period.exists(edge_number) ? PERIOD_W'(rise_period[edge_number]) :
        '0;
    u_track_if.period_count_q = period_count;

    u_slot_if.permit = permit(edge_number);

    u_table_if.read = read_at.exists(edge_number);
    u_table_if.write = write_index_at.exists(edge_number);
    u_table_if.addr = read_at.exists(edge_number) ? SEG_ADDR_W'(read_at[edge_number]) :
        write_index_at.exists(edge_number) ? SEG_ADDR_W'(write_index_at[edge_number]) : '0;
    u_table_if.wdata = write_index_at.exists(edge_number) ? write_word_at[edge_number] : '0;
  endtask

  // Pulses at the coming edge_number
  task automatic sample_pulses(longint edge_number, output line_t row);
    foreach (row[i]) row[i] = 0;
    row[ColEdge] = edge_number;
    row[ColFill] = u_stat_if.fill;
    row[5] = u_stat_if.denied;
    row[6] = u_stat_if.late;
    row[7] = u_stat_if.spacing;
    row[8] = u_stat_if.missed;
    row[ColPush] = u_stat_if.log_push;
    row[10] = u_stat_if.log_overflow;
    // The second region is only defined for a slot with two
    if (u_slot_if.slot) begin
      row[ColRegion]   = u_slot_if.region;
      row[ColRegion+1] = u_slot_if.two_regions ? u_slot_if.region_other : '0;
      row[ColRegion+2] = u_slot_if.two_regions;
      row[ColRegion+3] = u_dut.three_regions;
    end
    if (u_stat_if.log_push) begin
      row[ColEntry]   = u_dut.u_group.entry.group;
      row[ColEntry+1] = u_dut.u_group.entry.period_count;
      row[ColEntry+2] = u_dut.u_group.entry.first_phase;
      row[ColEntry+3] = u_dut.u_group.entry.fired;
      row[ColEntry+4] = u_dut.u_group.entry.denied;
      row[ColEntry+5] = u_dut.u_group.entry.filled;
      row[ColEntry+6] = u_dut.u_group.entry.group_end;
    end

    // Skips of waiting slots at their own edge, as the design sees them
    if (u_dut.u_walk.skip_at_slot_edge) begin
      if (u_stat_if.completing) begin
        edge_skips_completing++;
      end else begin
        edge_skips_spacing++;
      end
    end

    // The strobe's own view across the interfaces
    if (u_slot_if.slot !== (u_stat_if.strobe && !u_stat_if.fill)) begin
      fail($sformatf(
           "edge_number %0d: slot %b with strobe %b and fill %b",
           edge_number,
           u_slot_if.slot,
           u_stat_if.strobe,
           u_stat_if.fill
           ));
    end
    if ((u_slot_if.fired !== u_stat_if.fired) || (u_stat_if.fired && !u_slot_if.slot)) begin
      fail($sformatf(
           "edge_number %0d: fired %b to the governor, %b counted",
           edge_number,
           u_slot_if.fired,
           u_stat_if.fired
           ));
    end
  endtask

  // Outputs and status as they stand after the edge before
  task automatic sample_after(ref line_t row);
    row[ColStrobe] = shot_strobe;
    row[2] = shot_id;
    row[3] = fire;
    row[ColStatus] = u_stat_if.active_bank;
    row[ColStatus+1] = u_stat_if.swap_pending;
    row[ColStatus+2] = u_stat_if.completing;
    row[ColStatus+3] = u_stat_if.log_level;
    row[ColStatus+4] = u_stat_if.next_id;
    row[ColStatus+5] = u_stat_if.log_head.group;
    row[ColStatus+6] = u_stat_if.log_head.period_count;
    row[ColStatus+7] = u_stat_if.log_head.first_phase;
    row[ColStatus+8] = u_stat_if.log_head.fired;
    row[ColStatus+9] = u_stat_if.log_head.denied;
    row[ColStatus+10] = u_stat_if.log_head.filled;
    row[ColStatus+11] = u_stat_if.log_head.group_end;
    if (pending_read) begin
      row[ColRead]   = 1;
      row[ColRead+1] = u_table_if.rdata[63:32];
      row[ColRead+2] = u_table_if.rdata[31:0];
    end
  endtask

  function automatic bit eventful(line_t row, line_t previous);
    bit any = 1'b0;
    for (int i = ColStrobe; i < ColStatus; i++) begin
      if ((i != 2) && (i != 3) && (row[i] != 0)) begin
        any = 1'b1;
      end
    end
    for (int i = ColStatus; i < ColRegion; i++) begin
      if (row[i] != previous[i]) begin
        any = 1'b1;
      end
    end
    return any || (row[ColRead] != 0);
  endfunction

  task automatic compare(line_t row);
    bit ours = eventful(row, status_before);
    bit theirs = (next_expected < expected.size()) && (expected[next_expected][ColEdge] == row[ColEdge]);
    if (ours) begin
      events_seen++;
    end
    if (theirs) begin
      compared++;
      if (row != expected[next_expected]) begin
        fail($sformatf(
             "edge_number %0d\n  seen    %s\n  expected%s",
             row[ColEdge],
             show(
                 row
             ),
             show(
                 expected[next_expected]
             )
             ));
      end
      next_expected++;
    end else if (ours) begin
      fail($sformatf("edge_number %0d: unexpected events%s", row[ColEdge], show(row)));
    end
    for (int i = ColStatus; i < ColRegion; i++) begin
      status_before[i] = row[i];
    end
  endtask

  initial begin
    line_t row;
    read_stim();
    read_expected();

    state = ST_OFF;
    period_count = '0;
    settings.offset = '0;
    settings.slot_min = SLOT_MIN_RESET;
    settings.frame_shots = FRAME_SHOTS_RESET;
    settings.landing_window = LANDING_WINDOW_RESET;
    settings.landing_lead = LANDING_LEAD_RESET;
    u_cfg_if.enable_q = 1'b0;
    u_cfg_if.enable_d = 1'b0;
    u_cfg_if.active = '0;
    u_cfg_if.active.emit_window = EMIT_WINDOW_RESET;
    u_cfg_if.active.pulse_energy = PULSE_ENERGY_RESET;
    u_cfg_if.active.refill_period = REFILL_PERIOD_RESET;
    drive(0);
    foreach (status_before[i]) status_before[i] = 0;
    next_expected = 0;
    pending_read = 1'b0;
    first_line = 1'b1;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (longint edge_number = 1; edge_number <= finish + 1; edge_number++) begin
      drive(edge_number);
      @(posedge clk);
      if (!first_line) begin
        sample_after(pending);
        compare(pending);
      end
      sample_pulses(edge_number, row);
      pending = row;
      pending_read = u_table_if.read;
      first_line = 1'b0;
      if (u_stat_if.strobe !== 1'b1 && u_stat_if.strobe !== 1'b0) begin
        fail($sformatf("edge_number %0d: strobe unknown", edge_number));
      end
      @(negedge clk);
      if (rise_period.exists(edge_number)) begin
        period_count = period_count + 1'b1;
      end
      if (state_at.exists(edge_number)) begin
        state = lock_state_e'(state_at[edge_number]);
      end
    end

    wait (mult_done);
    if (next_expected != expected.size()) begin
      fail($sformatf(
           "%0d expected lines not reached, next at edge_number %0d",
           expected.size() - next_expected,
           expected[next_expected][ColEdge]
           ));
    end
    if ((edge_skips_completing == 0) || (edge_skips_spacing == 0)) begin
      fail($sformatf(
           "slots skipped at their edge: %0d during a completion, %0d too close to a strobe",
           edge_skips_completing,
           edge_skips_spacing
           ));
    end
    if (errors == 0) begin
      $display("tb_kl_sc_planner: PASS, %0d edges, %0d event lines matched, %0d multiplier vectors",
               finish, compared, mult_checked);
      $display("tb_kl_sc_planner: %0d slot edge skips in a completion, %0d within SLOT_MIN",
               edge_skips_completing, edge_skips_spacing);
    end else begin
      $display("tb_kl_sc_planner: FAIL, %0d mismatches", errors);
    end
    $finish;
  end

endmodule
