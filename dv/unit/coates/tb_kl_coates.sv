// Coates pipeline testbench: vectors from gen.py, random gaps and stalls

module tb_kl_coates;
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;

  localparam int TAG_W = 20;
  localparam int GAP_PERCENT = 20;
  localparam int STALL_PERCENT = 15;
  localparam int REPORT_LIMIT = 20;
  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(4);
  localparam logic [C_W-1:0] C_MAX = '1;
  localparam real LOG_BOUND = 0.01;
  localparam real C_SLACK = 1.0;

  typedef struct {
    logic [CNT_W-1:0]  count;
    logic [S_W-1:0]    sum;
    logic [N_W-1:0]    shots;
    logic [15:0]       dmin;
    logic [C_W-1:0]    value;
    logic [GAIN_W-1:0] gain;
    logic              cutoff;
    logic [C_W-1:0]    plain;
    real               exact;
  } vector_t;

  vector_t              vectors      [$];
  int                   vector_count;

  logic                 clk;
  logic                 rst_n;
  logic                 stall;
  logic                 in_valid;
  logic    [ CNT_W-1:0] in_count;
  logic    [   S_W-1:0] in_sum;
  logic    [   N_W-1:0] in_shots;
  logic    [      15:0] in_dmin;
  logic    [ TAG_W-1:0] in_tag;

  logic                 full_valid;
  logic    [   C_W-1:0] full_value;
  logic    [GAIN_W-1:0] full_gain;
  logic                 full_cutoff;
  logic    [ TAG_W-1:0] full_tag;

  logic                 plain_valid;
  logic    [   C_W-1:0] plain_value;
  logic    [GAIN_W-1:0] plain_gain;
  logic                 plain_cutoff;
  logic    [ TAG_W-1:0] plain_tag;

  int                   next_input;
  int                   full_seen;
  int                   plain_seen;
  int                   errors;
  int                   float_checked;
  int                   float_failed;
  bit                   failed_vectors[int];
  int                   stall_holds;
  longint               cycle;

  kl_coates #(
      .PILEUP_EN(1),
      .TAG_W    (TAG_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .stall     (stall),
      .in_valid  (in_valid),
      .in_count  (in_count),
      .in_sum    (in_sum),
      .in_shots  (in_shots),
      .in_dmin   (in_dmin),
      .in_tag    (in_tag),
      .out_valid (full_valid),
      .out_value (full_value),
      .out_gain  (full_gain),
      .out_cutoff(full_cutoff),
      .out_tag   (full_tag)
  );

  kl_coates #(
      .PILEUP_EN(0),
      .TAG_W    (TAG_W)
  ) u_dut_plain (
      .clk       (clk),
      .rst_n     (rst_n),
      .stall     (stall),
      .in_valid  (in_valid),
      .in_count  (in_count),
      .in_sum    (in_sum),
      .in_shots  (in_shots),
      .in_dmin   (in_dmin),
      .in_tag    (in_tag),
      .out_valid (plain_valid),
      .out_value (plain_value),
      .out_gain  (plain_gain),
      .out_cutoff(plain_cutoff),
      .out_tag   (plain_tag)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Vector file
  task automatic load_vectors();
    string   path;
    string   outdir;
    int      fd;
    int      fields;
    vector_t entry;
    if (!$value$plusargs("vectors=%s", path)) begin
      if ($value$plusargs("outdir=%s", outdir)) begin
        path = {outdir, "/vectors.txt"};
      end else begin
        path = "vectors.txt";
      end
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open vector file %s", path);
    end
    fields = 9;
    while (fields == 9) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %f\n",
          entry.count,
          entry.sum,
          entry.shots,
          entry.dmin,
          entry.value,
          entry.gain,
          entry.cutoff,
          entry.plain,
          entry.exact
      );
      if (fields == 9) begin
        vectors.push_back(entry);
      end else if (fields > 0) begin
        $fatal(1, "malformed line %0d in %s", vectors.size() + 1, path);
      end
    end
    $fclose(fd);
    vector_count = vectors.size();
    if (vector_count == 0) begin
      $fatal(1, "no vectors in %s", path);
    end
    $display("coates: %0d vectors from %s", vector_count, path);
  endtask

  // Driver: a vector is taken at an edge with in_valid high and stall low
  always @(posedge clk) begin
    if (!rst_n) begin
      next_input <= 0;
      in_valid   <= 1'b0;
      stall      <= 1'b0;
    end else begin
      int upcoming;
      upcoming = next_input + ((in_valid && !stall) ? 1 : 0);
      next_input <= upcoming;
      stall <= $urandom_range(99) < STALL_PERCENT;
      if (upcoming < vector_count && $urandom_range(99) >= GAP_PERCENT) begin
        in_valid <= 1'b1;
        in_count <= vectors[upcoming].count;
        in_sum   <= vectors[upcoming].sum;
        in_shots <= vectors[upcoming].shots;
        in_dmin  <= vectors[upcoming].dmin;
        in_tag   <= TAG_W'(upcoming);
      end else begin
        in_valid <= 1'b0;
        in_count <= 'x;
        in_sum   <= 'x;
        in_shots <= 'x;
        in_dmin  <= 'x;
        in_tag   <= 'x;
      end
    end
  end

  // Result checks, in order
  task automatic report(string what, int index, string detail);
    errors++;
    if (index >= 0 && index < vector_count) begin
      failed_vectors[index] = 1'b1;
    end
    if (errors <= REPORT_LIMIT) begin
      $error("%s vector %0d: %s", what, index, detail);
    end
  endtask

  function automatic string inputs(int index);
    string shots;
    shots = $sformatf("N %0d dmin %0d", vectors[index].shots, vectors[index].dmin);
    return {$sformatf("h %0d S %0d ", vectors[index].count, vectors[index].sum), shots};
  endfunction

  function automatic string result(logic [C_W-1:0] value, logic [GAIN_W-1:0] gain, logic cutoff);
    return $sformatf("c %h g %0d cut-off %b", value, gain, cutoff);
  endfunction

  // c against -N ln(1 - h/D) within 1% plus 1/16 count, or saturated where the bound allows
  function automatic bit within_bound(logic [C_W-1:0] value, real exact);
    real slack;
    slack = LOG_BOUND * exact + C_SLACK;
    if (value == C_MAX) begin
      return exact + slack >= real'(C_MAX);
    end
    return real'(value) - exact <= slack && exact - real'(value) <= slack;
  endfunction

  task automatic check_full(int index);
    if (index >= vector_count || full_tag != TAG_W'(index)) begin
      report("full", index, $sformatf("out of order, tag %0d", full_tag));
    end else if (full_value !== vectors[index].value || full_gain !== vectors[index].gain
        || full_cutoff !== vectors[index].cutoff) begin
      report("full", index, {
             inputs(index),
             ": got ",
             result(full_value, full_gain, full_cutoff),
             ", expected ",
             result(vectors[index].value, vectors[index].gain, vectors[index].cutoff)
             });
    end
    if (index < vector_count && !vectors[index].cutoff && vectors[index].count != 0) begin
      float_checked++;
      if (!within_bound(full_value, vectors[index].exact)) begin
        float_failed++;
        report("bound", index, $sformatf(
               "%s: c %0d, float %.3f", inputs(index), full_value, vectors[index].exact));
      end
    end
  endtask

  task automatic check_plain(int index);
    if (index >= vector_count || plain_tag != TAG_W'(index)) begin
      report("plain", index, $sformatf("out of order, tag %0d", plain_tag));
    end else if (plain_value !== vectors[index].plain || plain_gain !== GAIN_UNITY
        || plain_cutoff !== 1'b0) begin
      report("plain", index, {
             inputs(index),
             ": got ",
             result(plain_value, plain_gain, plain_cutoff),
             ", expected ",
             result(vectors[index].plain, GAIN_UNITY, 1'b0)
             });
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !stall) begin
      if (full_valid) begin
        check_full(full_seen);
        full_seen <= full_seen + 1;
      end
      if (plain_valid) begin
        check_plain(plain_seen);
        plain_seen <= plain_seen + 1;
      end
    end
  end

  // A stalled result stays in place
  logic              held_valid;
  logic [   C_W-1:0] held_value;
  logic [GAIN_W-1:0] held_gain;
  logic [ TAG_W-1:0] held_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      if (held_valid) begin
        stall_holds <= stall_holds + 1;
        if (!full_valid || full_value !== held_value || full_gain !== held_gain
            || full_tag !== held_tag) begin
          report("stall", int'(held_tag), "result changed while stalled");
        end
      end
      held_valid <= full_valid && stall;
      held_value <= full_value;
      held_gain  <= full_gain;
      held_tag   <= full_tag;
    end
  end

  // Sequence and watchdog
  initial begin
    longint limit;
    int failed;
    errors = 0;
    float_checked = 0;
    float_failed = 0;
    full_seen = 0;
    plain_seen = 0;
    stall_holds = 0;
    cycle = 0;
    load_vectors();
    limit = 3 * longint'(vector_count) + 1000;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (full_seen < vector_count || plain_seen < vector_count) begin
      @(posedge clk);
      cycle++;
      if (cycle > limit) begin
        $error("watchdog: %0d of %0d results after %0d cycles", full_seen, vector_count, cycle);
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (full_valid || plain_valid) begin
      report("drain", vector_count, "extra result after the last vector");
    end
    $display("coates: %0d vectors, %0d cycles, %0d stalled results held, %0d float checks",
             vector_count, cycle, stall_holds, float_checked);
    $display("coates: %0d errors, %0d outside the float bound", errors, float_failed);
    if (errors == 0 && stall_holds > 0 && float_checked > 0) begin
      $display("PASS");
      $display("%0d passed, 0 failed", vector_count);
    end else begin
      failed = failed_vectors.num() > 0 ? failed_vectors.num() : 1;
      $display("FAIL");
      $display("%0d passed, %0d failed", vector_count - failed, failed);
      $error("coates testbench failed");
    end
    $finish;
  end

endmodule
