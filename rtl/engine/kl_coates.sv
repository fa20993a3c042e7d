// Coates pile-up correction and gain code, one bin per cycle
// We compute c = -N ln(1 - h/D) with D = N - S in the fixed-point steps of the specification: a
// table seed for 1/D refined by one Newton-Raphson step, the remainder V = 1 - h/D, and the log of V
// after normalizing it by its leading zeros, from a 64-step table with linear interpolation. The same
// reciprocal gives the gain code N/D for pass 2. A cut-off is flagged per bin only, so the caller
// holds it for the rest of the pixel. A high stall freezes every stage, so a bin enters, and a
// result leaves, in a cycle where its valid is high and stall is low. Without PILEUP_EN, c = 16h and
// the gain code is 4.
module kl_coates
  import kl_pkg::*;
  import kl_coates_tables_pkg::*;
#(
    parameter int PILEUP_EN = 1,
    parameter int TAG_W = BIN_W,
    localparam int DMIN_W = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              stall,
    input  logic              in_valid,
    input  logic [ CNT_W-1:0] in_count,
    // Not used when PILEUP_EN = 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   S_W-1:0] in_sum,
    input  logic [   N_W-1:0] in_shots,
    input  logic [DMIN_W-1:0] in_dmin,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ TAG_W-1:0] in_tag,
    output logic              out_valid,
    output logic [   C_W-1:0] out_value,
    output logic [GAIN_W-1:0] out_gain,
    output logic              out_cutoff,
    output logic [ TAG_W-1:0] out_tag
);

  localparam logic [C_W-1:0] C_MAX = '1;
  localparam int M_W = N_W + 1;  // normalized D, 2^16 <= m < 2^17
  localparam int P_W = 4;  // floor(log2 D)
  localparam int E_W = 17;  // Newton-Raphson factor, UQ1.16
  localparam int X1_W = 17;
  localparam int R_W = 24;  // h/D and 1 - h/D, UQ0.24
  localparam int RATIO_W = CNT_W + X1_W;
  localparam int RATIO_PAD = 8;  // h X1 >> p is UQ0.16
  localparam int LEAD_W = 5;  // leading zeros of V, 0 to 23
  localparam int K_W = 6;
  localparam int F_W = R_W - 1 - K_W;
  localparam int INTERP_W = LM_STEP_W + F_W;
  localparam int L_W = 29;  // log, UQ5.24
  localparam int L_LOW_W = 14;  // N L is taken in two halves of L
  localparam int CORR_W = N_W + L_W - L_LOW_W;  // N L >> 14
  localparam int CORR_SHIFT = 20 - L_LOW_W;  // UQ5.24 times N down to UQ16.4
  localparam int GAIN_PRODUCT_W = N_W + X1_W;
  localparam int GAIN_SHIFT = 13;  // N X1 >> (p + 13) is N/D with three fraction bits
  localparam int GAIN_SCALED_W = GAIN_PRODUCT_W - GAIN_SHIFT;
  localparam logic [GAIN_W-1:0] GAIN_MAX = '1;
  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(4);

  typedef logic [LM_W-1:0] lm_row_t[2**K_W];
  typedef logic [LM_STEP_W-1:0] lm_step_row_t[2**K_W];

  // LM[k] and LM[k] - LM[k + 1] as two tables of 2^6 entries each
  function automatic lm_row_t lm_base_row();
    for (int index = 0; index < 2 ** K_W; index++) begin
      lm_base_row[index] = LM[index];
    end
  endfunction

  function automatic lm_step_row_t lm_step_row();
    for (int index = 0; index < 2 ** K_W; index++) begin
      lm_step_row[index] = LM_STEP_W'(LM[index] - LM[index+1]);
    end
  endfunction

  localparam lm_row_t LM_BASE = lm_base_row();
  localparam lm_step_row_t LM_STEP = lm_step_row();
  localparam logic [L_W-1:0] LM_OCTAVE = L_W'(LM[0]);  // ln 2

  if (PILEUP_EN != 0) begin : g_coates

    localparam int STAGES = 15;
    localparam logic [E_W:0] E_ONE = 1 << E_W;

    // Fields that ride along to the end
    typedef struct packed {
      logic [TAG_W-1:0] tag;
      logic [N_W-1:0]   shots;
      logic             compute;
      logic             cutoff;
    } side_t;

    logic        [             STAGES:1] valid_q;
    side_t                               side_q        [2:STAGES];
    logic                                advance;

    // Stage 1: D = N - S
    logic signed [              D_W-1:0] diff_q;
    logic        [            CNT_W-1:0] count1_q;
    logic        [           DMIN_W-1:0] dmin_q;
    logic        [            TAG_W-1:0] tag1_q;
    logic        [              N_W-1:0] shots1_q;

    // Stage 2: bypass decision, log2 D and D - h
    logic                                cut;
    logic                                empty;
    logic                                full;
    logic                                low;
    logic        [              P_W-1:0] log2_d;
    logic        [              N_W-1:0] diff2_q;
    logic        [              P_W-1:0] log2_q        [     2:7];
    logic        [            CNT_W-1:0] count_q       [     2:6];
    logic        [            CNT_W-1:0] rest_q        [     2:6];

    // Stage 3: normalize and seed
    logic        [              M_W-1:0] norm;
    logic        [              M_W-1:0] norm_q;
    logic        [           SEED_W-1:0] seed_q        [     3:5];

    // Stages 4 to 6: Newton-Raphson step
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [       M_W+SEED_W-1:0] norm_seed;
    logic        [       SEED_W+E_W-1:0] refined;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [              E_W-1:0] unity_q;
    logic        [              E_W-1:0] factor_q;
    logic        [             X1_W-1:0] recip_q;

    // Stages 7 to 9: h/D, (D - h)/D and V
    logic        [          RATIO_W-1:0] ratio_full_q;
    logic        [          RATIO_W-1:0] rest_full_q;
    logic        [RATIO_W+RATIO_PAD-1:0] ratio_shift;
    logic        [RATIO_W+RATIO_PAD-1:0] rest_shift;
    logic        [              R_W-1:0] ratio_q;
    logic        [              R_W-1:0] rest_ratio_q;
    logic        [              R_W-1:0] remain_q      [    9:10];

    // Stages 10 to 13: normalize V, table pair and interpolation
    logic        [           LEAD_W-1:0] lead;
    logic        [           LEAD_W-1:0] lead_q;
    logic        [              R_W-2:0] mantissa;
    logic        [              K_W-1:0] lm_index;
    logic        [              L_W-1:0] octave_q;
    logic        [             LM_W-1:0] lm_base_q;
    logic        [        LM_STEP_W-1:0] lm_step_q;
    logic        [              F_W-1:0] lm_frac_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [         INTERP_W-1:0] interp_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [              L_W-1:0] log_base_q;
    logic        [              L_W-1:0] log_q;

    // Stages 7 to 15: gain code, rounded N X1 >> (p + 14)
    logic        [   GAIN_PRODUCT_W-1:0] gain_full_q;
    logic        [    GAIN_SCALED_W-1:0] gain_scaled_q;
    logic        [    GAIN_SCALED_W-1:0] gain_half;
    logic        [           GAIN_W-1:0] gain_q        [    9:14];
    logic        [           GAIN_W-1:0] gain_out_q;

    // Stages 14 and 15: scale by N and clamp
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [      N_W+L_LOW_W-1:0] corr_low;
    logic        [           CORR_W-1:0] corr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [           CORR_W-1:0] corr_high_q;
    logic        [              N_W-1:0] corr_low_q;
    logic        [              C_W-1:0] value_q;

    assign advance = !stall;

    // Valid and side fields
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else if (advance) begin
        valid_q <= {valid_q[STAGES-1:1], in_valid};
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        side_q[2].tag     <= tag1_q;
        side_q[2].shots   <= shots1_q;
        side_q[2].compute <= !cut && !empty;
        side_q[2].cutoff  <= cut;
        for (int stage = 3; stage <= STAGES; stage++) begin
          side_q[stage] <= side_q[stage-1];
        end
      end
    end

    // Stage 1
    always_ff @(posedge clk) begin
      if (advance) begin
        diff_q   <= $signed({{(D_W - N_W) {1'b0}}, in_shots}) - $signed({1'b0, in_sum});
        count1_q <= in_count;
        dmin_q   <= in_dmin;
        tag1_q   <= in_tag;
        shots1_q <= in_shots;
      end
    end

    // Stage 2: cut off below PILEUP_DMIN, or where the bin would take all of D
    assign low   = diff_q < $signed({{(D_W - DMIN_W) {1'b0}}, dmin_q});
    assign empty = count1_q == '0;
    assign full  = diff_q <= $signed({{(D_W - CNT_W) {1'b0}}, count1_q});
    assign cut   = low || (!empty && full);

    always_comb begin
      log2_d = '0;
      for (int bit_index = 1; bit_index < N_W; bit_index++) begin
        if (diff_q[bit_index]) begin
          log2_d = P_W'(bit_index);
        end
      end
    end

    // D - h is only used where R >= 2^23, and there it is at most 4,094 for every D, so 12 bits
    // carry it and its product is no wider than h X1.
    always_ff @(posedge clk) begin
      if (advance) begin
        diff2_q    <= diff_q[N_W-1:0];
        log2_q[2]  <= log2_d;
        count_q[2] <= count1_q;
        rest_q[2]  <= diff_q[CNT_W-1:0] - count1_q;
      end
    end

    // Stage 3
    assign norm = {1'b0, diff2_q} << (5'(N_W) - 5'(log2_q[2]));

    always_ff @(posedge clk) begin
      if (advance) begin
        norm_q     <= norm;
        seed_q[3]  <= SEED[norm[N_W-1-:6]];
        log2_q[3]  <= log2_q[2];
        count_q[3] <= count_q[2];
        rest_q[3]  <= rest_q[2];
      end
    end

    // Stage 4: m X0
    assign norm_seed = norm_q * seed_q[3];

    always_ff @(posedge clk) begin
      if (advance) begin
        unity_q    <= norm_seed[M_W+SEED_W-1-:E_W];
        seed_q[4]  <= seed_q[3];
        log2_q[4]  <= log2_q[3];
        count_q[4] <= count_q[3];
        rest_q[4]  <= rest_q[3];
      end
    end

    // Stage 5: E = 2^17 - (m X0 >> 16)
    always_ff @(posedge clk) begin
      if (advance) begin
        factor_q   <= E_W'(E_ONE - {1'b0, unity_q});
        seed_q[5]  <= seed_q[4];
        log2_q[5]  <= log2_q[4];
        count_q[5] <= count_q[4];
        rest_q[5]  <= rest_q[4];
      end
    end

    // Stage 6: X1 = X0 E >> 16
    assign refined = seed_q[5] * factor_q;

    always_ff @(posedge clk) begin
      if (advance) begin
        recip_q    <= refined[SEED_W+E_W-1-:X1_W];
        log2_q[6]  <= log2_q[5];
        count_q[6] <= count_q[5];
        rest_q[6]  <= rest_q[5];
      end
    end

    // Stage 7: h X1, (D - h) X1 and N X1
    always_ff @(posedge clk) begin
      if (advance) begin
        ratio_full_q <= count_q[6] * recip_q;
        rest_full_q  <= rest_q[6] * recip_q;
        gain_full_q  <= side_q[6].shots * recip_q;
        log2_q[7]    <= log2_q[6];
      end
    end

    // Stage 8: R and (D - h)/D, each min((x X1 << 8) >> p, 2^24 - 1)
    assign ratio_shift = {ratio_full_q, RATIO_PAD'(0)} >> log2_q[7];
    assign rest_shift  = {rest_full_q, RATIO_PAD'(0)} >> log2_q[7];

    always_ff @(posedge clk) begin
      if (advance) begin
        ratio_q <= (ratio_shift[RATIO_W+RATIO_PAD-1:R_W] != '0) ? '1 : ratio_shift[R_W-1:0];
        rest_ratio_q <= (rest_shift[RATIO_W+RATIO_PAD-1:R_W] != '0) ? '1 : rest_shift[R_W-1:0];
      end
    end

    // Stage 9: V = 2^24 - R below one half, where the subtraction loses nothing, and (D - h)/D
    // from one half on. An empty bin gives R = 0 and V = 0 here, which its zero result ignores.
    always_ff @(posedge clk) begin
      if (advance) begin
        remain_q[9] <= ratio_q[R_W-1] ? rest_ratio_q : R_W'(-ratio_q);
      end
    end

    // Stages 8 and 9: gain code. Shifting by p + 13 first and rounding the last bit away equals
    // adding 2^(p + 13) before the shift by p + 14.
    assign gain_half = GAIN_SCALED_W'(((GAIN_SCALED_W + 1)'(gain_scaled_q) + 1'b1) >> 1);

    always_ff @(posedge clk) begin
      if (advance) begin
        gain_scaled_q <= GAIN_SCALED_W'(gain_full_q >> GAIN_SHIFT) >> log2_q[7];
        gain_q[9] <= (gain_half[GAIN_SCALED_W-1:GAIN_W] != '0) ? GAIN_MAX : gain_half[GAIN_W-1:0];
        for (int stage = 10; stage <= 14; stage++) begin
          gain_q[stage] <= gain_q[stage-1];
        end
      end
    end

    // Stage 10: leading zeros e
    always_comb begin
      lead = '0;
      for (int bit_index = 0; bit_index < R_W; bit_index++) begin
        if (remain_q[9][bit_index]) begin
          lead = LEAD_W'(R_W - 1 - bit_index);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        lead_q       <= lead;
        remain_q[10] <= remain_q[9];
      end
    end

    // Stage 11: M = V << e below its leading one, table pair and e ln 2
    assign mantissa = (R_W - 1)'(remain_q[10] << lead_q);
    assign lm_index = mantissa[R_W-2-:K_W];

    always_ff @(posedge clk) begin
      if (advance) begin
        octave_q  <= L_W'(lead_q) * LM_OCTAVE;
        lm_base_q <= LM_BASE[lm_index];
        lm_step_q <= LM_STEP[lm_index];
        lm_frac_q <= mantissa[F_W-1:0];
      end
    end

    // Stage 12: interpolation product and e ln 2 + LM[k]
    always_ff @(posedge clk) begin
      if (advance) begin
        interp_q   <= lm_step_q * lm_frac_q;
        log_base_q <= octave_q + L_W'(lm_base_q);
      end
    end

    // Stage 13: L
    always_ff @(posedge clk) begin
      if (advance) begin
        log_q <= log_base_q - L_W'(interp_q[INTERP_W-1:F_W]);
      end
    end

    // Stage 14: N L in two halves. The low product only reaches the sum from bit 14 up.
    assign corr_low = side_q[13].shots * log_q[L_LOW_W-1:0];

    always_ff @(posedge clk) begin
      if (advance) begin
        corr_high_q <= side_q[13].shots * log_q[L_W-1:L_LOW_W];
        corr_low_q  <= corr_low[N_W+L_LOW_W-1:L_LOW_W];
      end
    end

    // Stage 15: c = min(N L >> 20, 0xFFFFF), or zero, and the gain code of a cut-off bin
    assign corr = corr_high_q + CORR_W'(corr_low_q);

    always_ff @(posedge clk) begin
      if (advance) begin
        if (side_q[14].compute) begin
          value_q <= (corr[CORR_W-1:C_W+CORR_SHIFT] != '0) ? C_MAX
              : corr[C_W+CORR_SHIFT-1:CORR_SHIFT];
        end else begin
          value_q <= '0;
        end
        gain_out_q <= side_q[14].cutoff ? GAIN_MAX : gain_q[14];
      end
    end

    assign out_valid  = valid_q[STAGES];
    assign out_value  = value_q;
    assign out_gain   = gain_out_q;
    assign out_cutoff = side_q[STAGES].cutoff;
    assign out_tag    = side_q[STAGES].tag;

  end else begin : g_plain

    logic             valid_q;
    logic [  C_W-1:0] value_q;
    logic [TAG_W-1:0] tag_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (!stall) begin
        valid_q <= in_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (!stall) begin
        value_q <= C_W'({in_count, 4'b0});
        tag_q   <= in_tag;
      end
    end

    assign out_valid  = valid_q;
    assign out_value  = value_q;
    assign out_gain   = GAIN_UNITY;
    assign out_cutoff = 1'b0;
    assign out_tag    = tag_q;

  end

endmodule
