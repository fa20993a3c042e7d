// Pass 1 of a pixel engine: read and clear, pile-up correction, noise floor and threshold
// A job is taken once a working buffer is free. We request one bank word every four cycles, copy
// each response to the snapshot port and split it into four bins that enter the Coates pipeline one
// per cycle, so the bank read paces the whole pass. Corrected counts and gain codes go into the
// working buffer at their bin address, the counts also into the floor unit, and the pixel is
// offered to pass 2 once the threshold is known. A buffer stays taken until pass 2 releases it.
module kl_pass1
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;
#(
    parameter int PILEUP_EN = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
           kl_proc_if.use_              proc,
           kl_job_if.eng                job,
           kl_bank_if.eng               bank,
           kl_snap_if.eng               snap,
           kl_pass_if.p1                pass,
    output logic                        buf_wr_en,
    output logic                        buf_wr_buffer,
    output logic           [ BIN_W-1:0] buf_wr_addr,
    output logic           [   C_W-1:0] buf_wr_data,
    output logic           [GAIN_W-1:0] buf_wr_gain
);

  localparam int BUFFERS = 2;
  localparam int PHASE_W = $clog2(BINS_PER_WORD);
  localparam logic [WORD_ADDR_W-1:0] WORD_LAST = WORD_ADDR_W'(WORDS - 1);
  localparam logic [PHASE_W-1:0] PHASE_LAST = '1;

  typedef enum logic [1:0] {
    IDLE,
    BUSY,
    OFFER
  } state_e;

  state_e                   state_q;
  logic   [    BUFFERS-1:0] taken_q;
  logic                     buffer_q;
  logic   [     LANE_W-1:0] pixel_q;
  logic                     bank_q;
  logic                     last_q;
  logic                     free_buffer;
  logic                     job_take;
  logic                     pass_take;

  // Bank reads
  logic                     requesting_q;
  logic   [    PHASE_W-1:0] req_phase_q;
  logic   [WORD_ADDR_W-1:0] req_word_q;
  logic   [WORD_ADDR_W-1:0] rsp_word_q;
  logic                     read_done_q;

  // Snapshot copy
  logic                     snap_valid_q;
  logic   [WORD_ADDR_W-1:0] snap_word_q;
  logic   [     WORD_W-1:0] snap_data_q;

  // Bin feed
  logic   [     WORD_W-1:0] word_q;
  logic   [      PHASE_W:0] bins_left_q;
  logic                     feed_valid;
  logic   [      BIN_W-1:0] feed_bin_q;
  logic   [        S_W-1:0] sum_q;
  logic   [        N_W-1:0] shots_q;

  // Corrected bins
  logic                     coates_valid;
  logic   [        C_W-1:0] coates_value;
  logic   [     GAIN_W-1:0] coates_gain;
  logic                     coates_cutoff;
  logic   [      BIN_W-1:0] coates_bin;
  logic                     cut_q;
  logic                     cut;
  logic   [        C_W-1:0] value;

  // Floor results
  logic                     floor_done;
  logic   [    FLOOR_W-1:0] floor_level;
  logic   [     SQRT_W-1:0] floor_noise;
  logic   [        Y_W-1:0] floor_threshold;
  logic   [  AMBIENT_W-1:0] floor_ambient;

  // Job and hand-over, buffer 0 first when both are free
  assign free_buffer = taken_q[0];
  assign job.ready = state_q == IDLE && taken_q != '1;
  assign job_take = job.valid && job.ready;
  assign pass_take = pass.valid && pass.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
    end else begin
      case (state_q)
        IDLE: begin
          if (job_take) begin
            state_q <= BUSY;
          end
        end
        BUSY: begin
          if (floor_done) begin
            state_q <= OFFER;
          end
        end
        OFFER: begin
          if (pass_take) begin
            state_q <= IDLE;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q  <= '0;
      buffer_q <= 1'b0;
      pixel_q  <= '0;
      bank_q   <= 1'b0;
      last_q   <= 1'b0;
    end else begin
      for (int index = 0; index < BUFFERS; index++) begin
        if (job_take && free_buffer == 1'(index)) begin
          taken_q[index] <= 1'b1;
        end else if (pass.release_valid && pass.release_buffer == 1'(index)) begin
          taken_q[index] <= 1'b0;
        end
      end
      if (job_take) begin
        buffer_q <= free_buffer;
        pixel_q  <= job.pixel;
        bank_q   <= job.bank;
        last_q   <= job.last;
      end
    end
  end

  // Bank requests, one word every four cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requesting_q <= 1'b0;
      req_phase_q  <= '0;
      req_word_q   <= '0;
    end else if (job_take) begin
      requesting_q <= 1'b1;
      req_phase_q  <= '0;
      req_word_q   <= '0;
    end else if (requesting_q) begin
      req_phase_q <= req_phase_q + 1'b1;
      if (req_phase_q == PHASE_LAST) begin
        req_word_q <= req_word_q + 1'b1;
        if (req_word_q == WORD_LAST) begin
          requesting_q <= 1'b0;
        end
      end
    end
  end

  assign bank.req_valid = requesting_q && req_phase_q == '0;
  assign bank.req_lane  = pixel_q;
  assign bank.req_bank  = bank_q;
  assign bank.req_word  = req_word_q;

  // Responses and read done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_word_q  <= '0;
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= bank.rsp_valid && rsp_word_q == WORD_LAST;
      if (job_take) begin
        rsp_word_q <= '0;
      end else if (bank.rsp_valid) begin
        rsp_word_q <= rsp_word_q + 1'b1;
      end
    end
  end

  assign job.read_done = read_done_q;

  // Snapshot copy of every raw word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= bank.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bank.rsp_valid) begin
      snap_word_q <= rsp_word_q;
      snap_data_q <= bank.rsp_data;
    end
  end

  assign snap.valid = snap_valid_q;
  assign snap.pixel = pixel_q;
  assign snap.word  = snap_word_q;
  assign snap.data  = snap_data_q;

  // Word to bins. A response lands in the cycle that feeds the last bin of the previous word, so the
  // load takes priority over the shift.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bins_left_q <= '0;
    end else if (bank.rsp_valid) begin
      bins_left_q <= (PHASE_W + 1)'(BINS_PER_WORD);
    end else if (feed_valid) begin
      bins_left_q <= bins_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bank.rsp_valid) begin
      word_q <= bank.rsp_data;
    end else if (feed_valid) begin
      word_q <= word_q >> CNT_W;
    end
  end

  assign feed_valid = bins_left_q != '0;

  // Running sum S and bin index
  always_ff @(posedge clk) begin
    if (!rst_n || job_take) begin
      sum_q      <= '0;
      feed_bin_q <= '0;
    end else if (feed_valid) begin
      sum_q      <= sum_q + S_W'(word_q[CNT_W-1:0]);
      feed_bin_q <= feed_bin_q + 1'b1;
    end
  end

  // N = span x SPAD count, stable while the bank drains
  always_ff @(posedge clk) begin
    shots_q <= proc.span * proc.param.spad_count;
  end

  // The bank read sets the pace, so the pipeline never stalls here
  kl_coates #(
      .PILEUP_EN(PILEUP_EN),
      .TAG_W    (BIN_W)
  ) u_coates (
      .clk       (clk),
      .rst_n     (rst_n),
      .stall     (1'b0),
      .in_valid  (feed_valid),
      .in_count  (word_q[CNT_W-1:0]),
      .in_sum    (sum_q),
      .in_shots  (shots_q),
      .in_dmin   (proc.param.pileup_dmin),
      .in_tag    (feed_bin_q),
      .out_valid (coates_valid),
      .out_value (coates_value),
      .out_gain  (coates_gain),
      .out_cutoff(coates_cutoff),
      .out_tag   (coates_bin)
  );

  // Cut-off, held from its first bin to the end of the pixel. D only falls, so the D < PILEUP_DMIN
  // rule holds on by itself, but the rule for D <= h does not when the next bins are empty.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_q <= 1'b0;
    end else if (job_take) begin
      cut_q <= 1'b0;
    end else if (coates_valid && coates_cutoff) begin
      cut_q <= 1'b1;
    end
  end

  assign cut           = coates_cutoff || cut_q;
  assign value         = cut_q ? '0 : coates_value;

  // Working buffer write
  assign buf_wr_en     = coates_valid;
  assign buf_wr_buffer = buffer_q;
  assign buf_wr_addr   = coates_bin;
  assign buf_wr_data   = value;
  assign buf_wr_gain   = cut_q ? '1 : coates_gain;

  kl_floor u_floor (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (coates_valid),
      .in_bin     (coates_bin),
      .in_value   (value),
      .in_cutoff  (cut),
      .blank_end  (proc.param.blank_end),
      .range_limit(proc.param.range_limit),
      .noise_min  (proc.param.noise_min),
      .thr_k      (proc.param.thr_k),
      .min_height (proc.param.min_height),
      .done       (floor_done),
      .floor_level(floor_level),
      .noise      (floor_noise),
      .threshold  (floor_threshold),
      .ambient    (floor_ambient)
  );

  // Hand-over to pass 2
  assign pass.valid        = state_q == OFFER;
  assign pass.pixel        = pixel_q;
  assign pass.buffer       = buffer_q;
  assign pass.last         = last_q;
  assign pass.floor_level  = floor_level;
  assign pass.noise        = floor_noise;
  assign pass.threshold    = floor_threshold;
  assign pass.info.ambient = floor_ambient;
  assign pass.info.pileup  = cut_q;

endmodule
