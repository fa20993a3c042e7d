// Pass 2 of a pixel engine: matched filter and echo finder
//
// A pixel handed over by pass 1 is read from its working buffer one bin per cycle, filtered and
// streamed through the echo detector, whose maxima go into the ranked list as they are found, and
// the buffer is released once its last bin has been read. When that bin has left the detector, the
// kept candidates go through the divider and the range stage in list order to the candidate store,
// followed by the pixel summary. We leave 32 empty slots between pixels, which are the zero levels
// that both neighbouring windows see outside bins 0 to 2,047, so the next pixel is read while the
// previous one is still in the detector or being sent.
module kl_pass2
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;
(
    input logic           clk,
    input logic           rst_n,
          kl_proc_if.use_ proc,
          kl_pass_if.p2   pass,
          kl_cand_if.eng  cand
);
  localparam int GAP = WINDOW_HALF;
  localparam int GAP_W = $clog2(GAP);
  localparam int FLUSH_W = 7;
  localparam int SUBBIN_W = 8;
  localparam int DIVIDEND_W = Y_W + SUBBIN_W;
  localparam int DEN_W = Y_W + 2;
  localparam int RANGE_STAGES = 4;
  localparam int SEND_CYCLES = CANDS + 1 + FRAC_W + RANGE_STAGES;

  typedef struct packed {
    logic last;
    logic ctx;
  } slot_tag_t;

  typedef struct packed {
    slot_tag_t         slot;
    logic [GAIN_W-1:0] gain;
  } bin_tag_t;

  typedef struct packed {
    logic                  done;
    logic                  ctx;
    logic [CAND_IDX_W-1:0] rank;
  } send_tag_t;

  typedef struct packed {
    send_tag_t        send;
    logic             negative;
    logic [BIN_W-1:0] bin;
  } divide_tag_t;

  // Frame parameters
  kl_param_t param_q;

  // Start-up flush
  logic [FLUSH_W-1:0] flush_count;
  logic flushed;

  // Pixel contexts, two so that one pixel can be read while the one before is sent
  logic [1:0] ctx_busy;
  logic [1:0][LANE_W-1:0] ctx_pixel;
  logic [1:0][FLOOR_W-1:0] ctx_floor;
  logic [1:0][SQRT_W-1:0] ctx_noise;
  logic [1:0][Y_W-1:0] ctx_threshold;
  kl_pixel_info_t [1:0] ctx_info;
  logic write_ctx;

  // Reader
  logic take;
  logic reading;
  logic [BIN_W-1:0] read_addr;
  logic read_buffer;
  logic read_ctx;
  logic [GAP_W-1:0] gap_count;
  logic read_last;
  logic slot_valid;
  slot_tag_t slot_tag;
  logic count_valid;
  slot_tag_t count_tag;
  logic [C_W-1:0] count;
  logic [GAIN_W-1:0] gain;

  // Filter and detector
  logic level_valid;
  bin_tag_t level_tag;
  logic [Y_W-1:0] level;
  logic found_valid;
  kl_cand_t found;
  logic [Y_W-1:0] found_num;
  logic found_num_negative;
  logic [DEN_W-1:0] found_den;
  logic end_valid;
  logic end_ctx;

  // List and sender
  logic list_clear;
  logic [CAND_IDX_W:0] list_count;
  logic [CAND_IDX_W:0] issue_index;
  logic [BIN_W-1:0] issue_bin;
  logic [Y_W-1:0] issue_num;
  logic issue_num_negative;
  logic [DEN_W-1:0] issue_den;
  kl_cand_t read_cand;
  logic sending;
  logic send_ctx;
  logic issue_valid;
  logic issue_done;
  divide_tag_t issue_tag;
  logic quotient_valid;
  logic [FRAC_W-1:0] quotient;
  logic quotient_overflow;
  divide_tag_t quotient_tag;
  logic range_valid;
  logic signed [FRAC_W-1:0] range_frac;
  logic [RANGE_W-1:0] range_value;
  logic range_clamp;
  send_tag_t range_tag;
  kl_cand_t out_cand;

  // Frame parameters
  // The filter, detector and range stage use them deep in their arithmetic, so they are taken
  // from a register of our own. They change only when a frame starts to drain, which is long
  // before its first bin gets here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_q <= PARAM_RESET;
    end else begin
      param_q <= proc.param;
    end
  end

  // Start-up flush: the detector's delay lines are not reset, so no pixel is taken before zeros
  // have filled them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_count <= '0;
    end else if (!flushed) begin
      flush_count <= flush_count + 1'b1;
    end
  end

  assign flushed = &flush_count;

  // Hand-over
  assign pass.ready = flushed && !reading && gap_count == '0 && !ctx_busy[write_ctx];
  assign take = pass.valid && pass.ready;

  always_ff @(posedge clk) begin
    if (take) begin
      ctx_pixel[write_ctx] <= pass.pixel;
      ctx_floor[write_ctx] <= pass.floor_level;
      ctx_noise[write_ctx] <= pass.noise;
      ctx_threshold[write_ctx] <= pass.threshold;
      ctx_info[write_ctx] <= pass.info;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ctx <= 1'b0;
      ctx_busy  <= '0;
    end else begin
      if (take) begin
        write_ctx <= !write_ctx;
      end
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (take && write_ctx == ctx[0]) begin
          ctx_busy[ctx] <= 1'b1;
        end else if (range_valid && range_tag.done && range_tag.ctx == ctx[0]) begin
          ctx_busy[ctx] <= 1'b0;
        end
      end
    end
  end

  // Buffer reads, one bin per cycle, then the gap
  assign read_last = read_addr == BIN_W'(BINS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      read_addr <= '0;
      read_buffer <= 1'b0;
      read_ctx <= 1'b0;
      gap_count <= '0;
    end else if (take) begin
      reading <= 1'b1;
      read_addr <= '0;
      read_buffer <= pass.buffer;
      read_ctx <= write_ctx;
    end else if (reading) begin
      read_addr <= read_addr + 1'b1;
      if (read_last) begin
        reading   <= 1'b0;
        gap_count <= GAP_W'(GAP - 1);
      end
    end else if (gap_count != '0) begin
      gap_count <= gap_count - 1'b1;
    end
  end

  assign pass.rd_en = reading;
  assign pass.rd_buffer = read_buffer;
  assign pass.rd_addr = read_addr;

  // The last read's data arrives in the release cycle, after which pass 1 may write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass.release_valid  <= 1'b0;
      pass.release_buffer <= 1'b0;
    end else begin
      pass.release_valid <= reading && read_last;
      if (reading && read_last) begin
        pass.release_buffer <= read_buffer;
      end
    end
  end

  // Read data register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_tag <= '0;
      count_valid <= 1'b0;
      count_tag <= '0;
    end else begin
      slot_valid <= reading;
      slot_tag <= '{last: read_last, ctx: read_ctx};
      count_valid <= slot_valid;
      count_tag <= slot_tag;
    end
  end

  always_ff @(posedge clk) begin
    count <= slot_valid ? pass.rd_data : '0;
    gain  <= slot_valid ? pass.rd_gain : '0;
  end

  // Filter, with the gain code of bin i riding along to y(i)
  kl_echo_filter #(
      .TAG_W($bits(bin_tag_t))
  ) u_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .taps     (param_q.taps),
      .shift    (param_q.filter_shift),
      .in_valid (count_valid),
      .in_tag   (bin_tag_t'{slot: count_tag, gain: gain}),
      .in_count (count),
      .out_valid(level_valid),
      .out_tag  (level_tag),
      .out_level(level)
  );

  // Detector
  kl_echo_detect u_detect (
      .clk              (clk),
      .rst_n            (rst_n),
      .base_half        (param_q.base_half),
      .hard_width       (param_q.hard_width),
      .soft_width       (param_q.soft_width),
      .hard_ratio       (param_q.hard_ratio),
      .soft_ratio       (param_q.soft_ratio),
      .near_bin         (param_q.near_bin),
      .prom_k           (param_q.prom_k),
      .keep_k           (param_q.keep_k),
      .threshold        (ctx_threshold),
      .floor_level      (ctx_floor),
      .noise            (ctx_noise),
      .in_valid         (level_valid),
      .in_last          (level_tag.slot.last),
      .in_ctx           (level_tag.slot.ctx),
      .in_gain          (level_tag.gain),
      .in_level         (level),
      .cand_valid       (found_valid),
      .cand             (found),
      .cand_num         (found_num),
      .cand_num_negative(found_num_negative),
      .cand_den         (found_den),
      .end_valid        (end_valid),
      .end_ctx          (end_ctx)
  );

  // Candidate list. The output stage reads it until the summary leaves, and the next pixel's first
  // maximum reaches it no earlier than GAP + 1 cycles after the end marker, so sending must be
  // shorter than that.
  if (SEND_CYCLES > GAP) begin : g_send_too_long
    $error("sending a list takes %0d cycles, more than the gap of %0d", SEND_CYCLES, GAP);
  end

  assign list_clear = range_valid && range_tag.done;

  kl_cand_list u_list (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (list_clear),
      .in_valid          (found_valid),
      .in_cand           (found),
      .in_num            (found_num),
      .in_num_negative   (found_num_negative),
      .in_den            (found_den),
      .issue_index       (issue_index[CAND_IDX_W-1:0]),
      .issue_bin         (issue_bin),
      .issue_num         (issue_num),
      .issue_num_negative(issue_num_negative),
      .issue_den         (issue_den),
      .read_index        (range_tag.rank),
      .read_cand         (read_cand),
      .count             (list_count)
  );

  // Sender: kept candidates in list order, then the summary token
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending <= 1'b0;
      send_ctx <= 1'b0;
      issue_index <= '0;
    end else if (end_valid) begin
      sending <= 1'b1;
      send_ctx <= end_ctx;
      issue_index <= '0;
    end else if (sending) begin
      if (issue_done) begin
        sending <= 1'b0;
      end else begin
        issue_index <= issue_index + 1'b1;
      end
    end
  end

  assign issue_valid = sending;
  assign issue_done = issue_index == list_count;
  assign issue_tag = '{
          send: '{done: issue_done, ctx: send_ctx, rank: issue_index[CAND_IDX_W-1:0]},
          negative: issue_num_negative,
          bin: issue_bin
      };

  // Sub-bin offset and range
  kl_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DEN_W),
      .QUOTIENT_W(FRAC_W),
      .TAG_W     ($bits(divide_tag_t))
  ) u_divider (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (issue_valid),
      .in_dividend ({issue_num, {SUBBIN_W{1'b0}}}),
      .in_divisor  (issue_den),
      .in_tag      (issue_tag),
      .out_valid   (quotient_valid),
      .out_quotient(quotient),
      .out_overflow(quotient_overflow),
      .out_tag     (quotient_tag)
  );

  kl_range #(
      .TAG_W($bits(send_tag_t))
  ) u_range (
      .clk         (clk),
      .rst_n       (rst_n),
      .range_offset(param_q.range_offset),
      .range_scale (param_q.range_scale),
      .in_valid    (quotient_valid),
      .in_bin      (quotient_tag.bin),
      .in_quotient (quotient),
      .in_overflow (quotient_overflow),
      .in_negative (quotient_tag.negative),
      .in_tag      (quotient_tag.send),
      .out_valid   (range_valid),
      .out_frac    (range_frac),
      .out_range   (range_value),
      .out_clamp   (range_clamp),
      .out_tag     (range_tag)
  );

  // Candidate store port
  always_comb begin
    out_cand = read_cand;
    out_cand.frac = range_frac;
    out_cand.range = range_value;
    out_cand.range_clamp = range_clamp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand.cand_valid <= 1'b0;
      cand.done_valid <= 1'b0;
    end else begin
      cand.cand_valid <= range_valid && !range_tag.done;
      cand.done_valid <= range_valid && range_tag.done;
    end
  end

  always_ff @(posedge clk) begin
    cand.cand_pixel <= ctx_pixel[range_tag.ctx];
    cand.cand_rank <= range_tag.rank;
    cand.cand <= out_cand;
    cand.done_pixel <= ctx_pixel[range_tag.ctx];
    cand.done_info <= ctx_info[range_tag.ctx];
  end

endmodule
