// Record formatter, output FIFO and snapshot port
// We work through the frame tokens from the head. A bank frame's records are built from the
// classifier's pixel results, which stay on the pixel port while we write their five beats, and a
// run gives 16 overrun records for each of its closed frames. Beats go through the output FIFO at
// one per cycle, and the output side counts them to mark the fifth beat of a record and the last
// record of a frame.
module kl_record
  import kl_pkg::*;
#(
    parameter int SNAPSHOT_EN = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
           kl_token_if.fmt               token,
           kl_pixrec_if.dst              pix,
           kl_proc_if.use_               proc,
           kl_snap_if.pack               snap0,
           kl_snap_if.pack               snap1,
           kl_stat_if.fmt                stat,
    output logic                         rec_tvalid,
    input  logic                         rec_tready,
    output logic            [BEAT_W-1:0] rec_tdata,
    output logic                         rec_tlast,
    output logic                         snap_tvalid,
    input  logic                         snap_tready,
    output logic            [BEAT_W-1:0] snap_tdata,
    output logic                         snap_tlast
);

  localparam int OUT_DEPTH = 128;
  localparam int BEAT_IDX_W = $clog2(RECORD_BEATS);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(RECORD_BEATS - 1);
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam logic [LANE_W-1:0] LAST_PIXEL = LANE_W'(LANES - 1);

  typedef logic [LANES-1:0][STAT_W-1:0] lane_drops_t;

  // Writer
  logic                         head_bank;
  logic                         head_run;
  logic                         run_pending;
  logic                         run_take;
  logic                         run_last_closed;
  logic                         run_pop;
  logic                         bank_pop;
  logic                         run_busy_q;
  logic        [   FRAME_W-1:0] run_frame_q;
  lane_drops_t                  run_drops_q;
  logic        [     LANES-1:0] run_hot_q;
  logic                         source_valid;
  logic                         write;
  logic                         record_end;
  logic                         frame_end;
  logic        [BEAT_IDX_W-1:0] beat_q;
  logic        [    LANE_W-1:0] pixel_q;
  logic        [    BEAT_W-1:0] beat;
  logic        [    BEAT_W-1:0] bank_status;
  logic        [    BEAT_W-1:0] run_status;
  logic        [    BEAT_W-1:0] echo_beat;
  kl_echo_t                     slot;
  logic                         fifo_full;

  // Output side
  logic                         out_take;
  logic        [BEAT_IDX_W-1:0] out_beat_q;
  logic        [   FRAME_W-1:0] out_frame_q;
  logic                         out_last_pixel_q;

  // Token head
  assign head_bank = token.head_valid && (token.head.kind == TOKEN_BANK);
  assign head_run = token.head_valid && (token.head.kind == TOKEN_RUN);
  assign run_pending = head_run && (token.head.run_emitted != token.head.run_closed);
  assign run_last_closed = token.head.run_emitted + 1'b1 == token.head.run_closed;

  // Source of the beat being written
  assign source_valid = run_busy_q || (head_bank && pix.valid);
  assign write = source_valid && !fifo_full;
  assign record_end = write && (beat_q == LAST_BEAT);
  assign frame_end = record_end && (pixel_q == LAST_PIXEL);

  // A run frame starts between frames, and its totals are latched as it starts
  assign run_take = run_pending && (!run_busy_q || frame_end);
  assign run_pop = head_run && token.head.run_ended
      && (token.head.run_emitted == token.head.run_opened) && (!run_busy_q || frame_end);
  assign bank_pop = !run_busy_q && head_bank && pix.valid && frame_end;

  assign pix.ready = !run_busy_q && head_bank && record_end;
  assign token.run_take = run_take;
  assign token.pop = run_pop || bank_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q      <= '0;
      pixel_q     <= '0;
      run_busy_q  <= 1'b0;
      run_frame_q <= '0;
      run_drops_q <= '0;
      run_hot_q   <= '0;
    end else begin
      if (write) begin
        beat_q <= (beat_q == LAST_BEAT) ? '0 : beat_q + 1'b1;
      end
      if (record_end) begin
        pixel_q <= pixel_q + 1'b1;
      end

      if (run_take) begin
        run_busy_q  <= 1'b1;
        run_frame_q <= token.head.frame + token.head.run_emitted;
        run_drops_q <= run_last_closed ? token.run_drops : '0;
        run_hot_q   <= run_last_closed ? token.run_hot : '0;
      end else if (run_busy_q && frame_end) begin
        run_busy_q <= 1'b0;
      end
    end
  end

  // Status beats
  always_comb begin
    bank_status = '0;
    bank_status[ST_FRAME_LSB+:FRAME_W] = token.head.frame;
    bank_status[ST_PIXEL_LSB+:LANE_W] = pix.rec.pixel;
    bank_status[ST_ECHOES_LSB+:3] = pix.rec.echo_count;
    bank_status[ST_OVERFLOW_BIT] = pix.rec.overflow;
    bank_status[ST_AMBIENT_LSB+:AMBIENT_W] = pix.rec.ambient;
    bank_status[ST_DROPS_LSB+:STAT_W] = token.head_drops[pixel_q];
    bank_status[ST_SUPPRESSED_LSB+:4] = pix.rec.suppressed;
    bank_status[ST_HOT_BIT] = token.head_hot[pixel_q];
    bank_status[ST_PILEUP_BIT] = pix.rec.pileup;
    bank_status[ST_REPEAT_BIT] = token.head_flags.repeat_seen;
    bank_status[ST_SKIP_BIT] = token.head_flags.skip_seen;
    bank_status[ST_ID_ERROR_BIT] = token.head_flags.id_error;
    bank_status[ST_LONG_BIT] = token.head_flags.long_span;
    bank_status[ST_SHORT_BIT] = token.head_flags.short_frame;
    bank_status[ST_NO_PREV_BIT] = pix.rec.no_prev;
  end

  always_comb begin
    run_status = '0;
    run_status[ST_FRAME_LSB+:FRAME_W] = run_frame_q;
    run_status[ST_PIXEL_LSB+:LANE_W] = pixel_q;
    run_status[ST_DROPS_LSB+:STAT_W] = run_drops_q[pixel_q];
    run_status[ST_OVERRUN_BIT] = 1'b1;
    run_status[ST_HOT_BIT] = run_hot_q[pixel_q];
  end

  // Echo beats, an empty slot gives a zero beat
  assign slot = pix.rec.slots[SLOT_IDX_W'(beat_q-1'b1)];

  always_comb begin
    echo_beat = '0;
    if (slot.valid) begin
      echo_beat[EC_RANGE_LSB+:RANGE_W] = slot.range;
      echo_beat[EC_INTENSITY_LSB+:INTENSITY_W] = slot.intensity;
      echo_beat[EC_WIDTH_LSB+:MEAS_W] = slot.width;
      echo_beat[EC_RISE_LSB+:MEAS_W] = slot.rise;
      echo_beat[EC_CLASS_LSB+:2] = slot.cls;
      echo_beat[EC_VALID_BIT] = 1'b1;
      echo_beat[EC_PROTECT_BIT] = slot.protect;
      echo_beat[EC_CLAMP_BIT] = slot.range_clamp;
      echo_beat[EC_BIN_LSB+:BIN_W] = slot.bin;
    end
  end

  always_comb begin
    if (beat_q == '0) begin
      beat = run_busy_q ? run_status : bank_status;
    end else begin
      beat = run_busy_q ? '0 : echo_beat;
    end
  end

  // Output FIFO
  kl_out_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(BEAT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (write),
      .push_data(beat),
      .full     (fifo_full),
      .out_valid(rec_tvalid),
      .out_ready(rec_tready),
      .out_data (rec_tdata)
  );

  // Output beat count, record end and frame end
  assign out_take  = rec_tvalid && rec_tready;
  assign rec_tlast = rec_tvalid && (out_beat_q == LAST_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q       <= '0;
      out_frame_q      <= '0;
      out_last_pixel_q <= 1'b0;
    end else if (out_take) begin
      out_beat_q <= (out_beat_q == LAST_BEAT) ? '0 : out_beat_q + 1'b1;
      if (out_beat_q == '0) begin
        out_frame_q      <= rec_tdata[ST_FRAME_LSB+:FRAME_W];
        out_last_pixel_q <= rec_tdata[ST_PIXEL_LSB+:LANE_W] == LAST_PIXEL;
      end
    end
  end

  assign stat.frame_done = out_take && rec_tlast && out_last_pixel_q;
  assign stat.frame_done_number = out_frame_q;

  // Snapshot port
  if (SNAPSHOT_EN != 0) begin : g_snapshot
    kl_snapshot u_snapshot (
        .clk   (clk),
        .rst_n (rst_n),
        .proc  (proc),
        .snap0 (snap0),
        .snap1 (snap1),
        .tvalid(snap_tvalid),
        .tready(snap_tready),
        .tdata (snap_tdata),
        .tlast (snap_tlast),
        .done  (stat.snap_done)
    );
  end else begin : g_no_snapshot
    // The snapshot inputs have no load in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_snapshot;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_snapshot = ^{
        snap_tready,
        snap0.valid,
        snap0.pixel,
        snap0.word,
        snap0.data,
        snap1.valid,
        snap1.pixel,
        snap1.word,
        snap1.data,
        proc.active,
        proc.start,
        proc.frame,
        proc.param.snap_pixel,
        proc.param.snap_enable
    };
    assign snap_tvalid = 1'b0;
    assign snap_tdata = '0;
    assign snap_tlast = 1'b0;
    assign stat.snap_done = 1'b0;
  end
endmodule
