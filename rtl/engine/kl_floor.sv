// Noise floor and detection threshold of one pixel
// Corrected counts are summed over 32 blocks of 64 bins as they stream past. A block before the
// cut-off has mean sum/64, and the block that holds the cut-off has sum/j when j >= 1 of its
// bins precede it, taken with a table reciprocal. After the last bin we rank the means of the
// blocks that are in window and used, one block per cycle against all 32, and take the one at index
// n/4 as the floor. Then come the square root of the noise level, the threshold and the ambient
// level, all held from done until the next pixel's done.
module kl_floor
  import kl_pkg::*;
  import kl_coates_tables_pkg::*;
#(
    localparam int K_W = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [    BIN_W-1:0] in_bin,
    input  logic [      C_W-1:0] in_value,
    input  logic                 in_cutoff,
    input  logic [    BIN_W-1:0] blank_end,
    input  logic [    BIN_W-1:0] range_limit,
    input  logic [  FLOOR_W-1:0] noise_min,
    input  logic [      K_W-1:0] thr_k,
    input  logic [  FLOOR_W-1:0] min_height,
    output logic                 done,
    output logic [  FLOOR_W-1:0] floor_level,
    output logic [   SQRT_W-1:0] noise,
    output logic [      Y_W-1:0] threshold,
    output logic [AMBIENT_W-1:0] ambient
);

  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int OFFSET_W = $clog2(BLOCK_BINS);
  localparam int RANK_W = $clog2(BLOCKS + 1);
  localparam int ROOT_W = FLOOR_W + C_FRAC;
  localparam int LEVEL_PRODUCT_W = K_W + ROOT_W / 2;
  localparam logic [OFFSET_W-1:0] OFFSET_LAST = '1;
  localparam logic [BLOCK_W-1:0] BLOCK_LAST = '1;
  localparam logic [FLOOR_W-1:0] AMBIENT_MAX = FLOOR_W'((1 << AMBIENT_W) - 1);
  localparam int RECIP_PART_W = (PARTIAL_RECIP_W + 2) / 3;  // the product is taken in three parts
  localparam int RECIP_LOW_W = PARTIAL_RECIP_W - 2 * RECIP_PART_W;
  localparam int PART_PRODUCT_W = BLOCK_SUM_W + RECIP_PART_W;
  localparam int LOW_PRODUCT_W = BLOCK_SUM_W + RECIP_LOW_W;
  localparam int MEAN_PRODUCT_W = BLOCK_SUM_W + PARTIAL_RECIP_W;
  localparam int PARTIAL_SHIFT = 16;

  // Block sums
  logic                       block_first;
  logic [    BLOCK_SUM_W-1:0] block_sum_q;
  logic                       block_cut_q;
  logic [       OFFSET_W-1:0] cut_offset_q;
  logic                       block_close_q;
  logic [        BLOCK_W-1:0] block_index_q;

  // Block means
  logic                       close_valid_q;
  logic [        BLOCK_W-1:0] close_index_q;
  logic [    BLOCK_SUM_W-1:0] close_sum_q;
  logic [PARTIAL_RECIP_W-1:0] close_recip_q;
  logic                       close_cut_q;
  logic                       close_used_q;
  logic                       mean_valid_q;
  logic [        BLOCK_W-1:0] mean_index_q;
  logic [        FLOOR_W-1:0] mean_full_q;
  logic [ PART_PRODUCT_W-1:0] mean_high_q;
  logic [ PART_PRODUCT_W-1:0] mean_middle_q;
  logic [  LOW_PRODUCT_W-1:0] mean_low_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ MEAN_PRODUCT_W-1:0] cut_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       mean_cut_q;
  logic                       mean_used_q;
  logic [        FLOOR_W-1:0] mean_q         [BLOCKS];
  logic [         BLOCKS-1:0] used_q;
  logic [         BLOCKS-1:0] window_q;

  // Ranking
  logic                       rank_setup_q;
  logic                       ranking_q;
  logic [        BLOCK_W-1:0] rank_index_q;
  logic [         BLOCKS-1:0] member_q;
  logic [         RANK_W-1:0] target_q;
  logic [         BLOCKS-1:0] member;
  logic [         RANK_W-1:0] member_count;
  logic                       probe_valid_q;
  logic                       probe_last_q;
  logic [        BLOCK_W-1:0] probe_index_q;
  logic [        FLOOR_W-1:0] probe_mean_q   [   1:2];
  logic                       probe_member_q [   1:2];
  logic                       below_valid_q;
  logic                       below_last_q;
  logic [         BLOCKS-1:0] below_q;
  logic [         BLOCKS-1:0] below;
  logic [         RANK_W-1:0] rank;
  logic                       chosen_last_q;
  logic [        FLOOR_W-1:0] chosen_q;

  // Noise and threshold
  logic                       root_start_q;
  logic [        FLOOR_W-1:0] level_q;
  logic [        FLOOR_W-1:0] floor_q;
  logic                       root_done;
  logic [       ROOT_W/2-1:0] root;
  logic                       scale_q;
  logic [LEVEL_PRODUCT_W-1:0] scaled_q;
  logic                       margin_valid_q;
  logic [        FLOOR_W-1:0] margin_q;
  logic                       done_q;
  logic [        FLOOR_W-1:0] floor_level_q;
  logic [         SQRT_W-1:0] noise_q;
  logic [            Y_W-1:0] threshold_q;
  logic [      AMBIENT_W-1:0] ambient_q;

  // Block accumulation
  assign block_first = in_bin[OFFSET_W-1:0] == '0;

  // Offset of the first cut-off bin in the block
  always_ff @(posedge clk) begin
    if (in_valid) begin
      block_sum_q <= (block_first ? '0 : block_sum_q) + BLOCK_SUM_W'(in_value);
      if (block_first || !block_cut_q) begin
        block_cut_q  <= in_cutoff;
        cut_offset_q <= in_bin[OFFSET_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_close_q <= 1'b0;
    end else begin
      block_close_q <= in_valid && in_bin[OFFSET_W-1:0] == OFFSET_LAST;
    end
  end

  always_ff @(posedge clk) begin
    block_index_q <= in_bin[BIN_W-1:OFFSET_W];
  end

  // Block means: full blocks sum >> 6, the cut-off block (sum RECIP[j]) >> 16. The entries of RECIP
  // below PARTIAL_MIN do not fit the operand, but such a block is left out anyway.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      mean_valid_q  <= 1'b0;
    end else begin
      close_valid_q <= block_close_q;
      mean_valid_q  <= close_valid_q;
    end
  end

  assign cut_product = {mean_high_q, (RECIP_PART_W + RECIP_LOW_W)'(0)}
      + MEAN_PRODUCT_W'({mean_middle_q, RECIP_LOW_W'(0)}) + MEAN_PRODUCT_W'(mean_low_q);

  always_ff @(posedge clk) begin
    if (block_close_q) begin
      close_index_q <= block_index_q;
      close_sum_q   <= block_sum_q;
      close_recip_q <= RECIP[cut_offset_q][PARTIAL_RECIP_W-1:0];
      close_cut_q   <= block_cut_q;
      close_used_q  <= !block_cut_q || cut_offset_q >= OFFSET_W'(PARTIAL_MIN);
    end
    if (close_valid_q) begin
      mean_index_q  <= close_index_q;
      mean_full_q   <= close_sum_q[BLOCK_SUM_W-1:OFFSET_W];
      mean_high_q   <= close_sum_q * close_recip_q[PARTIAL_RECIP_W-1-:RECIP_PART_W];
      mean_middle_q <= close_sum_q * close_recip_q[RECIP_LOW_W+:RECIP_PART_W];
      mean_low_q    <= close_sum_q * close_recip_q[RECIP_LOW_W-1:0];
      mean_cut_q    <= close_cut_q;
      mean_used_q   <= close_used_q;
    end
    if (mean_valid_q) begin
      mean_q[mean_index_q] <= mean_cut_q ? cut_product[PARTIAL_SHIFT+:FLOOR_W] : mean_full_q;
      used_q[mean_index_q] <= mean_used_q;
    end
  end

  // Range window per block
  always_ff @(posedge clk) begin
    for (int block = 0; block < BLOCKS; block++) begin
      window_q[block] <= (BIN_W'(block * BLOCK_BINS + BLOCK_BINS - 1) >= blank_end) &&
                         (BIN_W'(block * BLOCK_BINS) <= range_limit);
    end
  end

  // Rank set-up: in-window blocks and the index of the floor among them
  assign member = window_q & used_q;

  always_comb begin
    member_count = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      member_count = member_count + RANK_W'(member[block]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_setup_q <= 1'b0;
      ranking_q    <= 1'b0;
      rank_index_q <= '0;
    end else begin
      rank_setup_q <= mean_valid_q && mean_index_q == BLOCK_LAST;
      if (rank_setup_q) begin
        ranking_q    <= 1'b1;
        rank_index_q <= '0;
      end else if (ranking_q) begin
        rank_index_q <= rank_index_q + 1'b1;
        if (rank_index_q == BLOCK_LAST) begin
          ranking_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rank_setup_q) begin
      member_q <= member;
      target_q <= member_count >> 2;
    end
  end

  // Probe pipeline: pick a block, find the members below it, count them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_q <= 1'b0;
      below_valid_q <= 1'b0;
      probe_last_q  <= 1'b0;
      below_last_q  <= 1'b0;
      chosen_last_q <= 1'b0;
    end else begin
      probe_valid_q <= ranking_q;
      below_valid_q <= probe_valid_q;
      probe_last_q  <= ranking_q && rank_index_q == BLOCK_LAST;
      below_last_q  <= probe_last_q;
      chosen_last_q <= below_last_q;
    end
  end

  always_ff @(posedge clk) begin
    probe_index_q     <= rank_index_q;
    probe_mean_q[1]   <= mean_q[rank_index_q];
    probe_member_q[1] <= member_q[rank_index_q];
  end

  // Ties go to the lower block, so every member gets its own rank
  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      if (BLOCK_W'(block) < probe_index_q) begin
        below[block] = member_q[block] && mean_q[block] <= probe_mean_q[1];
      end else begin
        below[block] = member_q[block] && mean_q[block] < probe_mean_q[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    below_q           <= below;
    probe_mean_q[2]   <= probe_mean_q[1];
    probe_member_q[2] <= probe_member_q[1];
  end

  always_comb begin
    rank = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      rank = rank + RANK_W'(below_q[block]);
    end
  end

  // The floor is 0 when no block is in window
  always_ff @(posedge clk) begin
    if (rank_setup_q) begin
      chosen_q <= '0;
    end else if (below_valid_q && probe_member_q[2] && rank == target_q) begin
      chosen_q <= probe_mean_q[2];
    end
  end

  // Square root of 16 max(F, NOISE_MIN)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_start_q <= 1'b0;
    end else begin
      root_start_q <= chosen_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (chosen_last_q) begin
      floor_q <= chosen_q;
      level_q <= (chosen_q > noise_min) ? chosen_q : noise_min;
    end
  end

  kl_isqrt #(
      .IN_W(ROOT_W)
  ) u_isqrt (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (root_start_q),
      .radicand({level_q, {C_FRAC{1'b0}}}),
      .done    (root_done),
      .root    (root)
  );

  // Threshold F + max((THR_K Q) >> 4, MIN_HEIGHT)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q        <= 1'b0;
      margin_valid_q <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      scale_q        <= root_done;
      margin_valid_q <= scale_q;
      done_q         <= margin_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (root_done) begin
      scaled_q <= thr_k * root;
    end
    if (scale_q) begin
      margin_q <= (FLOOR_W'(scaled_q >> 4) > min_height) ? FLOOR_W'(scaled_q >> 4) : min_height;
    end
    if (margin_valid_q) begin
      floor_level_q <= floor_q;
      noise_q       <= SQRT_W'(root);
      threshold_q   <= Y_W'(floor_q) + Y_W'(margin_q);
      ambient_q     <= AMBIENT_W'((floor_q > AMBIENT_MAX) ? AMBIENT_MAX : floor_q);
    end
  end

  assign done        = done_q;
  assign floor_level = floor_level_q;
  assign noise       = noise_q;
  assign threshold   = threshold_q;
  assign ambient     = ambient_q;

endmodule
