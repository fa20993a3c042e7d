// Ingest and sanitizer: sixteen lane checkers, the shot tracker and the burst FIFOs.
// Every lane has its own pipeline, so all sixteen lanes take one event per cycle without any
// arbitration. The shot tracker gives every lane the frame state and parameters of the edge its
// event came in at, and the lanes push accepted events with the frame's bank into their FIFO.
module kl_ingest
  import kl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [    LANES-1:0]           tdc_valid,
    input logic [    LANES-1:0][TS_W-1:0] tdc_time,
    input logic [    LANES-1:0]           tdc_parity,
    input logic                           shot_strobe,
    input logic [SHOT_ID_W-1:0]           shot_id,

    kl_ctrl_if.use_   ctrl,
    kl_evt_if.src     evt,
    kl_frame_if.trk   frame,
    kl_stat_if.ingest stat
);

  logic                        frame_open;
  logic                        open_pulse;
  logic                        close_pulse;
  logic [BIN_W-1:0]            blank_end;
  logic [BIN_W-1:0]            range_limit;
  logic [HOT_W-1:0]            hot_limit;
  logic                        frame_bank;
  logic                        frame_overrun;

  logic [LANES-1:0]            lane_push;
  logic [LANES-1:0][BIN_W-1:0] lane_bin;
  logic [LANES-1:0]            lane_pending;
  logic [LANES-1:0]            lane_hot_set;
  logic [LANES-1:0]            fifo_full;
  logic [LANES-1:0]            fifo_valid;
  logic [LANES-1:0]            fifo_pop;
  logic [LANES-1:0][BANKS-1:0] fifo_busy;
  logic [BANKS-1:0]            pending_busy;
  logic [BANKS-1:0]            bank_busy;
  kl_param_t                   shadow_sampled_q;
  kl_param_t                   shadow_open_q;
  logic                        first_q;

  // Shot tracker
  kl_shot_track u_track (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .shot_strobe           (shot_strobe),
      .shot_id               (shot_id),
      .enable                (ctrl.enable),
      .init_done             (evt.init_done),
      .shadow_shots_per_frame(ctrl.shadow.shots_per_frame),
      .shadow_listen_timeout (ctrl.shadow.listen_timeout),
      .shadow_blank_end      (ctrl.shadow.blank_end),
      .shadow_range_limit    (ctrl.shadow.range_limit),
      .shadow_hot_limit      (ctrl.shadow.hot_limit),
      .shadow_skip_max       (ctrl.shadow.skip_max),
      .free_valid            (frame.free_valid),
      .free_bank             (frame.free_bank),
      .open_allowed          (frame.open_allowed),
      .frame_open            (frame_open),
      .open_pulse            (open_pulse),
      .close_pulse           (close_pulse),
      .close_span            (frame.close_span),
      .close_flags           (frame.close_flags),
      .blank_end             (blank_end),
      .range_limit           (range_limit),
      .hot_limit             (hot_limit),
      .frame_bank            (frame_bank),
      .frame_overrun         (frame_overrun),
      .missing_add           (stat.missing_add),
      .dup_shot              (stat.dup_shot),
      .id_error              (stat.id_error)
  );

  // Lanes and burst FIFOs
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    kl_ingest_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .tdc_valid    (tdc_valid[l]),
        .tdc_time     (tdc_time[l]),
        .tdc_parity   (tdc_parity[l]),
        .frame_open   (frame_open),
        .open_pulse   (open_pulse),
        .close_pulse  (close_pulse),
        .blank_end    (blank_end),
        .range_limit  (range_limit),
        .hot_limit    (hot_limit),
        .frame_overrun(frame_overrun),
        .fifo_full    (fifo_full[l]),
        .push         (lane_push[l]),
        .push_bin     (lane_bin[l]),
        .pending      (lane_pending[l]),
        .drop_valid   (stat.drop_valid[l]),
        .drop_reason  (stat.drop_reason[l]),
        .hot_set      (lane_hot_set[l]),
        .hot          (frame.close_hot[l]),
        .drop_count   (frame.close_drops[l])
    );

    kl_burst_fifo u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (lane_push[l]),
        .push_bank (frame_bank),
        .push_bin  (lane_bin[l]),
        .pop       (fifo_pop[l]),
        .full      (fifo_full[l]),
        .head_valid(fifo_valid[l]),
        .head_bank (evt.bank[l]),
        .head_bin  (evt.bin[l]),
        .busy      (fifo_busy[l])
    );

    assign fifo_pop[l] = fifo_valid[l] & evt.ready[l];
  end

  assign evt.valid = fifo_valid;

  // Bank quiescence
  // Lane events of an open frame that are still being checked count for its bank as well, to be
  // safe, although a bank that holds an open frame is never drained.
  always_comb begin
    bank_busy = '0;
    for (int l = 0; l < LANES; l++) begin
      bank_busy = bank_busy | fifo_busy[l];
    end
    for (int b = 0; b < BANKS; b++) begin
      pending_busy[b] = (|lane_pending) & frame_open & ~frame_overrun & (frame_bank == b[0]);
    end
  end

  assign frame.ingest_busy = bank_busy | pending_busy;

  // Frame parameter set and first-frame flag
  // The tracker decides an open one edge after it samples the strobe and pulses it one edge later
  // still, so the full shadow set is delayed by two edges to match the values it took.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_sampled_q <= PARAM_RESET;
      shadow_open_q    <= PARAM_RESET;
      first_q          <= 1'b1;
    end else begin
      shadow_sampled_q <= ctrl.shadow;
      shadow_open_q    <= shadow_sampled_q;
      if (!ctrl.enable) begin
        first_q <= 1'b1;
      end else if (open_pulse) begin
        first_q <= 1'b0;
      end
    end
  end

  assign frame.open_param  = shadow_open_q;
  assign frame.open_first  = first_q;

  // Frame and statistics outputs
  assign frame.open        = open_pulse;
  assign frame.close       = close_pulse;
  assign frame.frame_open  = frame_open;
  assign stat.hot_set      = |lane_hot_set;

endmodule
