// Peak and sum of the per-bin minima of the two shot sets, over the bins in use. The minima are
// taken from the counters in the cycle that capture_i marks, and a pairwise tree of eight levels
// reduces them to the largest minimum, its bin and the sum of all minima. The minima and the first
// two levels are registered together, so the counters are free for the next window at once, and the
// tree then registers levels 4, 6, 7 and 8. Each stage takes a new window every cycle, and a payload
// rides along with each window.
module kl_xc_mon_search
  import kl_xc_pkg::*;
#(
    parameter int BINS      = MON_BINS,
    parameter int PAYLOAD_W = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                capture_i,
    input  logic [  MON_BIN_W:0]                bins_used_i,
    input  logic [     BINS-1:0][MON_CNT_W-1:0] count_a_i,
    input  logic [     BINS-1:0][MON_CNT_W-1:0] count_b_i,
    input  logic [PAYLOAD_W-1:0]                payload_i,
    output logic                                done_o,
    output logic [MON_CNT_W-1:0]                peak_o,
    output logic [MON_BIN_W-1:0]                bin_o,
    output logic [MON_SUM_W-1:0]                sum_o,
    output logic [PAYLOAD_W-1:0]                payload_o
);
  localparam int LEVELS = MON_TREE_LEVELS;

  if (BINS > (1 << LEVELS)) begin : g_bins_check
    $error("BINS %0d needs more than %0d tree levels", BINS, LEVELS);
  end

  // Leaves: minima of the bins in use
  logic [BINS-1:0][MON_CNT_W-1:0] leaf_peak;
  logic [BINS-1:0][MON_CNT_W-1:0] leaf_sum;

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      if ((MON_BIN_W + 1)'(bin) < bins_used_i) begin
        leaf_peak[bin] = (count_b_i[bin] < count_a_i[bin]) ? count_b_i[bin] : count_a_i[bin];
      end else begin
        leaf_peak[bin] = '0;
      end
      leaf_sum[bin] = leaf_peak[bin];
    end
  end

  // Tree levels: the right child wins only when it is larger, so a tie keeps the lower bin. A node
  // at level l covers 2^l bins, so it needs l index bits and l more sum bits than a bin.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int CHILDREN = (BINS + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int NODES = (CHILDREN + 1) / 2;
    localparam int SUM_W = MON_CNT_W + level;
    localparam int INDEX_W = level;
    localparam bit REGISTERED = ((level % 2) == 0) || (level == LEVELS - 1);

    logic [ CHILDREN-1:0][MON_CNT_W-1:0] child_peak;
    logic [ CHILDREN-1:0][    SUM_W-2:0] child_sum;
    logic                                child_valid;
    logic [PAYLOAD_W-1:0]                child_payload;
    logic [    NODES-1:0][MON_CNT_W-1:0] node_peak;
    logic [    NODES-1:0][  INDEX_W-1:0] node_index;
    logic [    NODES-1:0][    SUM_W-1:0] node_sum;
    logic [    NODES-1:0][MON_CNT_W-1:0] out_peak;
    logic [    NODES-1:0][  INDEX_W-1:0] out_index;
    logic [    NODES-1:0][    SUM_W-1:0] out_sum;
    logic                                out_valid;
    logic [PAYLOAD_W-1:0]                out_payload;

    // Pair up the children, and pass an odd last child on with a zero index bit
    if (level == 1) begin : g_leaves
      assign child_peak    = leaf_peak;
      assign child_sum     = leaf_sum;
      assign child_valid   = capture_i;
      assign child_payload = payload_i;

      always_comb begin
        for (int node = 0; node < NODES; node++) begin
          if ((2 * node + 1 < CHILDREN) && (child_peak[2*node+1] > child_peak[2*node])) begin
            node_peak[node]  = child_peak[2*node+1];
            node_index[node] = 1'b1;
          end else begin
            node_peak[node]  = child_peak[2*node];
            node_index[node] = 1'b0;
          end
          node_sum[node] = (2 * node + 1 < CHILDREN) ?
              SUM_W'(child_sum[2*node]) + SUM_W'(child_sum[2*node+1]) : SUM_W'(child_sum[2*node]);
        end
      end
    end else begin : g_below
      logic [CHILDREN-1:0][INDEX_W-2:0] child_index;

      assign child_peak    = g_level[level-1].out_peak;
      assign child_index   = g_level[level-1].out_index;
      assign child_sum     = g_level[level-1].out_sum;
      assign child_valid   = g_level[level-1].out_valid;
      assign child_payload = g_level[level-1].out_payload;

      always_comb begin
        for (int node = 0; node < NODES; node++) begin
          if ((2 * node + 1 < CHILDREN) && (child_peak[2*node+1] > child_peak[2*node])) begin
            node_peak[node]  = child_peak[2*node+1];
            node_index[node] = {1'b1, child_index[2*node+1]};
          end else begin
            node_peak[node]  = child_peak[2*node];
            node_index[node] = {1'b0, child_index[2*node]};
          end
          node_sum[node] = (2 * node + 1 < CHILDREN) ?
              SUM_W'(child_sum[2*node]) + SUM_W'(child_sum[2*node+1]) : SUM_W'(child_sum[2*node]);
        end
      end
    end

    if (REGISTERED) begin : g_stage
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          out_valid <= 1'b0;
        end else begin
          out_valid <= child_valid;
        end
      end

      always_ff @(posedge clk) begin
        if (child_valid) begin
          out_peak    <= node_peak;
          out_index   <= node_index;
          out_sum     <= node_sum;
          out_payload <= child_payload;
        end
      end
    end else begin : g_wire
      assign out_peak    = node_peak;
      assign out_index   = node_index;
      assign out_sum     = node_sum;
      assign out_valid   = child_valid;
      assign out_payload = child_payload;
    end
  end

  assign done_o    = g_level[LEVELS].out_valid;
  assign peak_o    = g_level[LEVELS].out_peak[0];
  assign bin_o     = MON_BIN_W'(g_level[LEVELS].out_index[0]);
  assign sum_o     = MON_SUM_W'(g_level[LEVELS].out_sum[0]);
  assign payload_o = g_level[LEVELS].out_payload;

endmodule
