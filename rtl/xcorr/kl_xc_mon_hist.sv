// Bin counters of the interference monitor, one set of saturating counters per shot set. Each lane
// decodes its bin in two one-hot halves, every bin counts the lanes that hit it in a balanced adder
// tree, and the next stage adds that count to the bin of the current shot's set. A window start
// travels with its own events and restarts every counter, total and shot count from them, so the
// counters hold the whole of the old window in the cycle that end_o marks.
module kl_xc_mon_hist
  import kl_xc_pkg::*;
#(
    parameter int LANES = 16,
    parameter int BINS  = MON_BINS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [       LANES-1:0]                hit_i,
    input  logic [       LANES-1:0][MON_BIN_W-1:0] bin_i,
    input  logic                                   set_i,
    input  logic                                   start_i,
    input  logic                                   strobe_i,
    input  logic                                   end_i,
    output logic                                   end_o,
    output logic [        BINS-1:0][MON_CNT_W-1:0] count_a_o,
    output logic [        BINS-1:0][MON_CNT_W-1:0] count_b_o,
    output logic [ MON_TOTAL_W-1:0]                total_a_o,
    output logic [ MON_TOTAL_W-1:0]                total_b_o,
    output logic [MON_WINDOW_W-1:0]                shots_a_o,
    output logic [MON_WINDOW_W-1:0]                shots_b_o
);
  localparam int ADD_W = MON_ADD_W;
  localparam int HALF_W = MON_BIN_W / 2;
  localparam int HALF_LINES = 1 << HALF_W;
  localparam logic [MON_TOTAL_W-1:0] TOTAL_MAX = '1;

  if (LANES > XC_LANES) begin : g_lanes_check
    $error("LANES %0d is more than the %0d that a bin count holds", LANES, XC_LANES);
  end

  if (BINS > (1 << MON_BIN_W)) begin : g_bins_check
    $error("BINS %0d does not fit a %0d-bit bin number", BINS, MON_BIN_W);
  end

  // Lanes counted per bin, as a balanced tree of adders
  function automatic logic [ADD_W-1:0] lanes_in(input logic [LANES-1:0] lanes);
    logic [2*LANES-1:1][ADD_W-1:0] node;
    for (int leaf = 0; leaf < LANES; leaf++) begin
      node[LANES+leaf] = ADD_W'(lanes[leaf]);
    end
    for (int index = LANES - 1; index >= 1; index--) begin
      node[index] = node[2*index] + node[2*index+1];
    end
    return node[1];
  endfunction

  function automatic logic [MON_CNT_W-1:0] count_up(input logic [MON_CNT_W-1:0] count,
                                                    input logic [ADD_W-1:0] add);
    logic [MON_CNT_W:0] sum;
    sum = {1'b0, count} + (MON_CNT_W + 1)'(add);
    return sum[MON_CNT_W] ? '1 : sum[MON_CNT_W-1:0];
  endfunction

  function automatic logic [MON_TOTAL_W-1:0] total_up(input logic [MON_TOTAL_W-1:0] total,
                                                      input logic [ADD_W-1:0] add);
    logic [MON_TOTAL_W:0] sum;
    sum = {1'b0, total} + (MON_TOTAL_W + 1)'(add);
    return sum[MON_TOTAL_W] ? TOTAL_MAX : sum[MON_TOTAL_W-1:0];
  endfunction

  // Bin decode
  logic [LANES-1:0][HALF_LINES-1:0] high_line;
  logic [LANES-1:0][HALF_LINES-1:0] low_line;
  logic [ BINS-1:0][     LANES-1:0] bin_lanes;
  logic [ BINS-1:0][     ADD_W-1:0] add_d;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      high_line[lane] = HALF_LINES'(1) << bin_i[lane][MON_BIN_W-1-:HALF_W];
      low_line[lane]  = hit_i[lane] ? HALF_LINES'(1) << bin_i[lane][HALF_W-1:0] : '0;
    end
    for (int bin = 0; bin < BINS; bin++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bin_lanes[bin][lane] = high_line[lane][bin/HALF_LINES] && low_line[lane][bin%HALF_LINES];
      end
      add_d[bin] = lanes_in(bin_lanes[bin]);
    end
  end

  // Stage 1: lanes per bin and events of the cycle
  logic [ BINS-1:0][ADD_W-1:0] add_q;
  logic [ADD_W-1:0]            events_q;
  logic                        set_q;
  logic                        start_q;
  logic                        strobe_q;
  logic                        end_q;

  always_ff @(posedge clk) begin
    add_q <= add_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
      set_q    <= 1'b0;
      start_q  <= 1'b0;
      strobe_q <= 1'b0;
      end_q    <= 1'b0;
    end else begin
      events_q <= lanes_in(hit_i);
      set_q    <= set_i;
      start_q  <= start_i;
      strobe_q <= strobe_i;
      end_q    <= end_i;
    end
  end

  // Stage 2: counters of both sets
  logic [BINS-1:0][MON_CNT_W-1:0] count_a_q;
  logic [BINS-1:0][MON_CNT_W-1:0] count_b_q;

  logic [BINS-1:0][MON_CNT_W-1:0] count_sum;

  // One adder per bin serves the set of the current shot, and the other set holds or restarts
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      count_sum[bin] =
          count_up(start_q ? '0 : (set_q ? count_b_q[bin] : count_a_q[bin]), add_q[bin]);
    end
  end

  always_ff @(posedge clk) begin
    for (int bin = 0; bin < BINS; bin++) begin
      count_a_q[bin] <= set_q ? (start_q ? '0 : count_a_q[bin]) : count_sum[bin];
      count_b_q[bin] <= set_q ? count_sum[bin] : (start_q ? '0 : count_b_q[bin]);
    end
  end

  // Totals and shots of both sets
  logic [ MON_TOTAL_W-1:0] total_a_q;
  logic [ MON_TOTAL_W-1:0] total_b_q;
  logic [MON_WINDOW_W-1:0] shots_a_q;
  logic [MON_WINDOW_W-1:0] shots_b_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_a_q <= '0;
      total_b_q <= '0;
      shots_a_q <= '0;
      shots_b_q <= '0;
    end else begin
      total_a_q <= total_up(start_q ? '0 : total_a_q, set_q ? '0 : events_q);
      total_b_q <= total_up(start_q ? '0 : total_b_q, set_q ? events_q : '0);
      shots_a_q <= (start_q ? '0 : shots_a_q) + MON_WINDOW_W'(strobe_q && !set_q);
      shots_b_q <= (start_q ? '0 : shots_b_q) + MON_WINDOW_W'(strobe_q && set_q);
    end
  end

  assign end_o     = end_q;
  assign count_a_o = count_a_q;
  assign count_b_o = count_b_q;
  assign total_a_o = total_a_q;
  assign total_b_o = total_b_q;
  assign shots_a_o = shots_a_q;
  assign shots_b_o = shots_b_q;

endmodule
