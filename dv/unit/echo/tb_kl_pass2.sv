// Echo finder testbench: plays pass 1 and the working buffers, checks every candidate

module tb_kl_pass2;
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;

  localparam real CLOCK_PERIOD = 3.0;
  localparam int RESET_CYCLES = 8;
  localparam int PIXEL_BUDGET = BINS + 100;
  localparam int DONE_LIMIT = 2 * BINS + 400;
  localparam int WATCHDOG = 2_000_000;

  class cand_case;
    int bin;
    int frac;
    int range;
    int clamp;
    int peak;
    int intensity;
    int width;
    int rise;
    int cls;
    int protect;
  endclass

  class pixel_case;
    string name;
    int pixel;
    int floor_level;
    int noise;
    int threshold;
    int ambient;
    int pileup;
    int hold;
    logic [C_W-1:0] counts[BINS];
    logic [GAIN_W-1:0] gains[BINS];
    cand_case cands[$];
    int take_cycle;
  endclass

  class group_case;
    string name;
    kl_param_t param;
    pixel_case pixels[$];
  endclass

  logic clk;
  logic rst_n;
  int   cycle;

  kl_proc_if proc_if ();
  kl_pass_if pass_if ();
  kl_cand_if cand_if ();

  kl_pass2 u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (proc_if),
      .pass (pass_if),
      .cand (cand_if)
  );

  group_case groups[$];
  pixel_case offered[$];
  pixel_case pending[$];
  logic [C_W-1:0] buffers[2][BINS];
  logic [GAIN_W-1:0] gain_buffers[2][BINS];
  logic [1:0] owned;
  logic take;
  int pixels_sent;
  int pixels_done;
  int pixels_passed;
  int pixels_failed;
  int cands_checked;
  int errors;
  int received;
  int worst_interval;
  int worst_done;
  int last_take;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    end
  end

  assign take = pass_if.valid && pass_if.ready;

  // Working buffers, one cycle read latency, no data outside a read
  always @(posedge clk) begin
    logic [1:0] owned_next;
    if (pass_if.rd_en) begin
      if (rst_n && !owned[pass_if.rd_buffer]) begin
        report_error($sformatf("read of buffer %0d that pass 2 does not hold", pass_if.rd_buffer));
      end
      pass_if.rd_data <= buffers[pass_if.rd_buffer][pass_if.rd_addr];
      pass_if.rd_gain <= gain_buffers[pass_if.rd_buffer][pass_if.rd_addr];
    end else begin
      pass_if.rd_data <= 'x;
      pass_if.rd_gain <= 'x;
    end

    // Pass 2 holds a buffer from the hand-over to its release
    owned_next = owned;
    if (rst_n && take) begin
      owned_next[pass_if.buffer] = 1'b1;
    end
    if (rst_n && pass_if.release_valid) begin
      if (!owned[pass_if.release_buffer]) begin
        report_error($sformatf(
                     "release of buffer %0d that pass 2 does not hold", pass_if.release_buffer));
      end
      owned_next[pass_if.release_buffer] = 1'b0;
    end
    owned <= rst_n ? owned_next : '0;
  end

  function automatic void report_error(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Case file
  function automatic void read_cases(input string path);
    int fd;
    int ngroups;
    int npixels;
    int ncands;
    int value;
    int taps[4];
    int fields[10];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot open %s", path);
    end
    void'($fscanf(fd, "%d", ngroups));
    for (int g = 0; g < ngroups; g++) begin
      group_case grp = new();
      kl_param_t param = PARAM_RESET;
      int shift, prom_k, keep_k, hard_width, soft_width, hard_ratio, soft_ratio, near_bin;
      int range_scale, range_offset, base_half;
      if ($fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              grp.name,
              taps[0],
              taps[1],
              taps[2],
              taps[3],
              shift,
              prom_k,
              keep_k,
              hard_width,
              soft_width,
              hard_ratio,
              soft_ratio,
              near_bin,
              range_scale,
              range_offset,
              base_half,
              npixels
          ) != 17) begin
        $fatal(1, "FAIL: bad group line in %s", path);
      end
      for (int k = 0; k < 4; k++) begin
        param.taps[k] = 8'(taps[k]);
      end
      param.filter_shift = 4'(shift);
      param.prom_k = 8'(prom_k);
      param.keep_k = 8'(keep_k);
      param.hard_width = MEAS_W'(hard_width);
      param.soft_width = MEAS_W'(soft_width);
      param.hard_ratio = 8'(hard_ratio);
      param.soft_ratio = 8'(soft_ratio);
      param.near_bin = BIN_W'(near_bin);
      param.range_scale = 16'(range_scale);
      param.range_offset = 16'(range_offset);
      param.base_half = MEAS_W'(base_half);
      grp.param = param;
      for (int p = 0; p < npixels; p++) begin
        pixel_case px = new();
        if ($fscanf(
                fd,
                "%s %d %d %d %d %d %d %d",
                px.name,
                px.pixel,
                px.floor_level,
                px.noise,
                px.threshold,
                px.ambient,
                px.pileup,
                px.hold
            ) != 8) begin
          $fatal(1, "FAIL: bad pixel line in group %s", grp.name);
        end
        for (int b = 0; b < BINS; b++) begin
          if ($fscanf(fd, "%d", value) != 1) begin
            $fatal(1, "FAIL: short buffer in %s", px.name);
          end
          px.counts[b] = C_W'(value);
        end
        for (int b = 0; b < BINS; b++) begin
          if ($fscanf(fd, "%d", value) != 1) begin
            $fatal(1, "FAIL: short gain codes in %s", px.name);
          end
          px.gains[b] = GAIN_W'(value);
        end
        void'($fscanf(fd, "%d", ncands));
        for (int k = 0; k < ncands; k++) begin
          cand_case cd = new();
          for (int f = 0; f < 10; f++) begin
            if ($fscanf(fd, "%d", fields[f]) != 1) begin
              $fatal(1, "FAIL: short candidate in %s", px.name);
            end
          end
          cd.bin = fields[0];
          cd.frac = fields[1];
          cd.range = fields[2];
          cd.clamp = fields[3];
          cd.peak = fields[4];
          cd.intensity = fields[5];
          cd.width = fields[6];
          cd.rise = fields[7];
          cd.cls = fields[8];
          cd.protect = fields[9];
          px.cands.push_back(cd);
        end
        grp.pixels.push_back(px);
      end
      groups.push_back(grp);
    end
    $fclose(fd);
  endfunction

  // Candidate and summary checks
  function automatic void check_field(input string pixel, input int rank, input string field,
                                      input longint got, input longint want, inout bit ok);
    if (got != want) begin
      report_error($sformatf("%s rank %0d %s: got %0d, expected %0d", pixel, rank, field, got, want
                   ));
      ok = 1'b0;
    end
  endfunction

  bit pixel_ok;
  pixel_case head;
  cand_case want;

  always @(posedge clk) begin
    if (rst_n && take) begin
      head = offered.pop_front();
      head.take_cycle = cycle;
      pending.push_back(head);
      if (head.hold == 0 && last_take >= 0 && cycle - last_take > worst_interval) begin
        worst_interval = cycle - last_take;
      end
      last_take = cycle;
    end
    if (proc_if.start) begin
      last_take = -1;
    end

    if (rst_n && cand_if.cand_valid && cand_if.done_valid) begin
      report_error("candidate and summary in one cycle");
    end
    if (rst_n && cand_if.cand_valid) begin
      if (pending.size() == 0) begin
        report_error("candidate with no pixel outstanding");
      end else begin
        head = pending[0];
        if (received >= head.cands.size()) begin
          report_error($sformatf(
                       "%s: extra candidate, rank %0d bin %0d",
                       head.name,
                       cand_if.cand_rank,
                       cand_if.cand.bin
                       ));
          pixel_ok = 1'b0;
        end else begin
          want = head.cands[received];
          check_field(head.name, received, "rank", cand_if.cand_rank, received, pixel_ok);
          check_field(head.name, received, "pixel", cand_if.cand_pixel, head.pixel, pixel_ok);
          check_field(head.name, received, "bin", cand_if.cand.bin, want.bin, pixel_ok);
          check_field(head.name, received, "frac", cand_if.cand.frac, want.frac, pixel_ok);
          check_field(head.name, received, "range", cand_if.cand.range, want.range, pixel_ok);
          check_field(head.name, received, "clamp", cand_if.cand.range_clamp, want.clamp, pixel_ok);
          check_field(head.name, received, "peak", cand_if.cand.peak, want.peak, pixel_ok);
          check_field(head.name, received, "intensity", cand_if.cand.intensity, want.intensity,
                      pixel_ok);
          check_field(head.name, received, "width", cand_if.cand.width, want.width, pixel_ok);
          check_field(head.name, received, "rise", cand_if.cand.rise, want.rise, pixel_ok);
          check_field(head.name, received, "class", cand_if.cand.cls, want.cls, pixel_ok);
          check_field(head.name, received, "protect", cand_if.cand.protect, want.protect, pixel_ok);
          cands_checked++;
        end
        received++;
      end
    end
    if (rst_n && cand_if.done_valid) begin
      if (pending.size() == 0) begin
        report_error("summary with no pixel outstanding");
      end else begin
        head = pending.pop_front();
        check_field(head.name, -1, "candidate count", received, head.cands.size(), pixel_ok);
        check_field(head.name, -1, "summary pixel", cand_if.done_pixel, head.pixel, pixel_ok);
        check_field(head.name, -1, "ambient", cand_if.done_info.ambient, head.ambient, pixel_ok);
        check_field(head.name, -1, "pileup", cand_if.done_info.pileup, head.pileup, pixel_ok);
        if (cycle - head.take_cycle > worst_done) begin
          worst_done = cycle - head.take_cycle;
        end
        if (pixel_ok) begin
          pixels_passed++;
        end else begin
          pixels_failed++;
          $display("pixel %s failed", head.name);
        end
        received = 0;
        pixel_ok = 1'b1;
        pixels_done <= pixels_done + 1;
      end
    end
    foreach (pending[k]) begin
      if (cycle - pending[k].take_cycle > DONE_LIMIT) begin
        $fatal(1, "FAIL: %s not finished %0d cycles after hand-over", pending[k].name, DONE_LIMIT);
      end
    end
  end

  // Pass 1 side: one group of pixels per parameter set
  //
  // We drive just after an edge with at most one nonblocking write per signal and edge, and put
  // the next pixel up at the edge that takes the current one. Verilator 5.052 applies two such
  // writes of one time step in source order rather than the order they ran, and so lost valid.
  task automatic withdraw();
    pass_if.valid <= 1'b0;
    pass_if.pixel <= 'x;
    pass_if.buffer <= 'x;
    pass_if.floor_level <= 'x;
    pass_if.noise <= 'x;
    pass_if.threshold <= 'x;
    pass_if.info <= 'x;
  endtask

  task automatic offer(input pixel_case px, input bit last, input bit buffer);
    if (px.hold != 0 || owned[buffer]) begin
      withdraw();
      repeat (px.hold) @(posedge clk);
      while (owned[buffer]) @(posedge clk);
    end
    buffers[buffer] = px.counts;
    gain_buffers[buffer] = px.gains;
    offered.push_back(px);
    pass_if.valid <= 1'b1;
    pass_if.pixel <= LANE_W'(px.pixel);
    pass_if.buffer <= buffer;
    pass_if.last <= last;
    pass_if.floor_level <= FLOOR_W'(px.floor_level);
    pass_if.noise <= SQRT_W'(px.noise);
    pass_if.threshold <= Y_W'(px.threshold);
    pass_if.info <= '{ambient: AMBIENT_W'(px.ambient), pileup: px.pileup[0]};

    // Ready comes from registers, so it holds until the edge that takes the pixel
    do @(negedge clk); while (!pass_if.ready);
    @(posedge clk);
    pixels_sent++;
  endtask

  initial begin
    string outdir;
    string path;
    bit next_buffer;
    path = "cases.txt";
    if ($value$plusargs("outdir=%s", outdir)) begin
      path = {outdir, "/cases.txt"};
    end
    void'($value$plusargs("cases=%s", path));
    read_cases(path);
    $display("read %0d groups from %s", groups.size(), path);

    cycle = 0;
    pixels_sent = 0;
    pixels_done = 0;
    errors = 0;
    pixel_ok = 1'b1;
    received = 0;
    worst_interval = 0;
    worst_done = 0;
    last_take = -1;
    next_buffer = 1'b0;
    rst_n = 1'b0;
    proc_if.active = 1'b0;
    proc_if.start = 1'b0;
    proc_if.bank = 1'b0;
    proc_if.frame = '0;
    proc_if.span = '0;
    proc_if.prev_valid = 1'b0;
    proc_if.param = PARAM_RESET;
    pass_if.valid = 1'b0;
    pass_if.last = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    foreach (groups[g]) begin
      // Parameters change only while pass 2 is idle, as between frames
      while (pixels_done != pixels_sent) @(posedge clk);
      repeat (4) @(posedge clk);
      proc_if.param  <= groups[g].param;
      proc_if.active <= 1'b1;
      proc_if.start  <= 1'b1;
      proc_if.frame  <= FRAME_W'(g);
      @(posedge clk);
      proc_if.start <= 1'b0;
      foreach (groups[g].pixels[p]) begin
        offer(groups[g].pixels[p], p % 8 == 7, next_buffer);
        next_buffer = !next_buffer;
      end
      withdraw();
      while (pixels_done != pixels_sent) @(posedge clk);
      proc_if.active <= 1'b0;
    end
    repeat (20) @(posedge clk);

    if (cand_if.cand_valid || cand_if.done_valid) begin
      report_error("output after the last summary");
    end
    if (worst_interval > PIXEL_BUDGET) begin
      report_error($sformatf(
                   "back-to-back pixels %0d cycles apart, budget %0d", worst_interval, PIXEL_BUDGET
                   ));
    end
    $display("%0d pixels, %0d candidates checked", pixels_sent, cands_checked);
    $display("back-to-back interval %0d cycles, hand-over to summary at most %0d cycles",
             worst_interval, worst_done);
    $display("%0d passed, %0d failed", pixels_passed, pixels_failed);
    if (errors == 0 && pixels_failed == 0 && pixels_passed == pixels_sent) begin
      $display("PASS: tb_kl_pass2");
    end else begin
      $error("FAIL: tb_kl_pass2, %0d errors", errors);
    end
    $finish;
  end

endmodule
