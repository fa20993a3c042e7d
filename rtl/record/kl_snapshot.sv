// Snapshot packer, raw histogram of one pixel per frame
// When the draining frame has its snapshot enabled, we copy the selected pixel's words into a
// buffer of our own as pass 1 of the engine holding that pixel reads them, and send a header and
// the 512 words behind the copy as fast as the sink takes them. The engines never wait: a snapshot
// that would start while the buffer is still being sent is skipped, and the next header sent
// carries the skip flag.
module kl_snapshot
  import kl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
           kl_proc_if.use_              proc,
           kl_snap_if.pack              snap0,
           kl_snap_if.pack              snap1,
    output logic                        tvalid,
    input  logic                        tready,
    output logic           [BEAT_W-1:0] tdata,
    output logic                        tlast,
    output logic                        done
);

  localparam int COUNT_W = WORD_ADDR_W + 1;
  localparam int STAGES = 3;
  localparam int STAGE_W = $clog2(STAGES + 1);
  localparam int HEADER_SKIP_BIT = 63;
  localparam int BIN_SLOT_W = BEAT_W / BINS_PER_WORD;

  // Selected pixel words
  logic                   word_valid;
  logic [     LANE_W-1:0] word_pixel;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic [     WORD_W-1:0] word_data;
  logic                   word_hit;

  // Capture
  logic                   armed_q;
  logic                   capturing_q;
  logic [    COUNT_W-1:0] captured_q;
  logic                   busy_q;
  logic                   skipped_q;
  logic                   first_word;
  logic                   capture_start;
  logic                   capture_write;
  logic [     BEAT_W-1:0] header;
  logic [     BEAT_W-1:0] header_q;

  // Send
  logic [    COUNT_W-1:0] send_index_q;
  logic                   send_item_ready;
  logic                   send_issue;
  logic                   issue_pending_q;
  logic                   issue_header_q;
  logic                   issue_last_q;
  logic [     WORD_W-1:0] ram_data;
  logic [     BEAT_W-1:0] issue_beat;

  logic [    STAGE_W-1:0] stage_count_q;
  logic [       BEAT_W:0] stage_q         [STAGES];
  logic                   stage_pop;
  logic [    STAGE_W-1:0] stage_load_slot;
  logic                   stage_room;

  // The engine of the selected pixel
  always_comb begin
    if (proc.param.snap_pixel[0]) begin
      word_valid = snap1.valid;
      word_pixel = snap1.pixel;
      word_addr  = snap1.word;
      word_data  = snap1.data;
    end else begin
      word_valid = snap0.valid;
      word_pixel = snap0.pixel;
      word_addr  = snap0.word;
      word_data  = snap0.data;
    end
  end

  assign word_hit = proc.active && word_valid && (word_pixel == proc.param.snap_pixel);
  assign first_word = armed_q && word_hit;
  assign capture_start = first_word && !busy_q;
  assign capture_write = capture_start || (capturing_q && word_hit);

  always_comb begin
    header = '0;
    header[HEADER_SKIP_BIT] = skipped_q;
    header[ST_PIXEL_LSB+:LANE_W] = proc.param.snap_pixel;
    header[ST_FRAME_LSB+:FRAME_W] = proc.frame;
  end

  // Capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      capturing_q <= 1'b0;
      captured_q  <= '0;
      skipped_q   <= 1'b0;
      header_q    <= '0;
    end else begin
      if (proc.start) begin
        armed_q <= proc.param.snap_enable;
      end else if (first_word || !proc.active) begin
        armed_q <= 1'b0;
      end

      if (first_word && busy_q) begin
        skipped_q <= 1'b1;
      end

      if (capture_start) begin
        capturing_q <= 1'b1;
        captured_q <= COUNT_W'(1);
        skipped_q <= 1'b0;
        header_q <= header;
      end else if (capture_write) begin
        captured_q <= captured_q + 1'b1;
        if (captured_q == COUNT_W'(WORDS - 1)) begin
          capturing_q <= 1'b0;
        end
      end
    end
  end

  kl_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (send_issue && (send_index_q != '0)),
      .rd_addr(WORD_ADDR_W'(send_index_q - 1'b1)),
      .rd_data(ram_data),
      .wr_en  (capture_write),
      .wr_addr(word_addr),
      .wr_data(word_data)
  );

  // Send, item 0 is the header and item w + 1 is word w once it is in the buffer
  assign stage_room = (stage_count_q + STAGE_W'(issue_pending_q)) < STAGE_W'(STAGES);
  assign send_item_ready = (send_index_q != COUNT_W'(SNAP_BEATS)) && (send_index_q <= captured_q);
  assign send_issue = busy_q && send_item_ready && stage_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      send_index_q    <= '0;
      issue_pending_q <= 1'b0;
      issue_header_q  <= 1'b0;
      issue_last_q    <= 1'b0;
    end else begin
      issue_pending_q <= send_issue;
      issue_header_q  <= send_index_q == '0;
      issue_last_q    <= send_index_q == COUNT_W'(SNAP_BEATS - 1);
      if (capture_start) begin
        busy_q       <= 1'b1;
        send_index_q <= '0;
      end else if (done) begin
        busy_q <= 1'b0;
      end
      if (send_issue) begin
        send_index_q <= send_index_q + 1'b1;
      end
    end
  end

  // Four bins per beat, zero-extended to 16 bits each
  always_comb begin
    issue_beat = '0;
    if (issue_header_q) begin
      issue_beat = header_q;
    end else begin
      for (int bin = 0; bin < BINS_PER_WORD; bin++) begin
        issue_beat[bin*BIN_SLOT_W+:CNT_W] = ram_data[bin*CNT_W+:CNT_W];
      end
    end
  end

  // Output stage, shifting towards the head on every beat taken
  assign stage_pop = tvalid && tready;
  assign stage_load_slot = stage_count_q - STAGE_W'(stage_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_count_q <= '0;
      for (int slot = 0; slot < STAGES; slot++) begin
        stage_q[slot] <= '0;
      end
    end else begin
      stage_count_q <= stage_count_q + STAGE_W'(issue_pending_q) - STAGE_W'(stage_pop);
      for (int slot = 0; slot < STAGES; slot++) begin
        if (issue_pending_q && (stage_load_slot == STAGE_W'(slot))) begin
          stage_q[slot] <= {issue_last_q, issue_beat};
        end else if (stage_pop && (slot < STAGES - 1)) begin
          stage_q[slot] <= stage_q[slot+1];
        end
      end
    end
  end

  assign tvalid = stage_count_q != '0;
  assign tdata  = stage_q[0][BEAT_W-1:0];
  assign tlast  = stage_q[0][BEAT_W] && tvalid;
  assign done   = stage_pop && stage_q[0][BEAT_W];
endmodule
