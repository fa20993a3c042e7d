// Shot tracker: checks strobe IDs, counts the shot span and decides when frames open and close.
// The strobe is registered with its ID, ENABLE, INIT_DONE and the shadow parameters, and the
// frame state for that input edge is registered one cycle later, next to the lane checks of the
// same edge. At each edge we close on a listen timeout or a cleared ENABLE first, then add a
// strobe's missed shots before the SHOTS_PER_FRAME check, so a strobe can close a frame and open
// the next.
module kl_shot_track
  import kl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           shot_strobe,
    input  logic           [SHOT_ID_W-1:0] shot_id,
    input  logic                           enable,
    input  logic                           init_done,
    input  logic           [    SPF_W-1:0] shadow_shots_per_frame,
    input  logic           [TIMEOUT_W-1:0] shadow_listen_timeout,
    input  logic           [    BIN_W-1:0] shadow_blank_end,
    input  logic           [    BIN_W-1:0] shadow_range_limit,
    input  logic           [    HOT_W-1:0] shadow_hot_limit,
    input  logic           [          7:0] shadow_skip_max,
    input  logic                           free_valid,
    input  logic                           free_bank,
    input  logic                           open_allowed,
    output logic                           frame_open,
    output logic                           open_pulse,
    output logic                           close_pulse,
    output logic           [   SPAN_W-1:0] close_span,
    output kl_shot_flags_t                 close_flags,
    output logic           [    BIN_W-1:0] blank_end,
    output logic           [    BIN_W-1:0] range_limit,
    output logic           [    HOT_W-1:0] hot_limit,
    output logic                           frame_bank,
    output logic                           frame_overrun,
    output logic           [SHOT_ID_W-1:0] missing_add,
    output logic                           dup_shot,
    output logic                           id_error
);

  // Parameters the tracker and the lanes use
  typedef struct packed {
    logic [SPF_W-1:0]     shots_per_frame;
    logic [TIMEOUT_W-1:0] listen_timeout;
    logic [BIN_W-1:0]     blank_end;
    logic [BIN_W-1:0]     range_limit;
    logic [HOT_W-1:0]     hot_limit;
    logic [7:0]           skip_max;
  } frame_param_t;

  // Flags gathered by the strobes of one frame
  typedef struct packed {
    logic repeat_seen;
    logic skip_seen;
    logic id_error;
  } id_flags_t;

  localparam logic [SPAN_W-1:0] SPAN_MAX = '1;
  localparam logic [TIMEOUT_W-1:0] SINCE_MAX = '1;
  localparam logic [SHOT_ID_W-1:0] IN_ORDER = 1;

  localparam frame_param_t FRAME_PARAM_RESET = '{
      shots_per_frame: PARAM_RESET.shots_per_frame,
      listen_timeout: PARAM_RESET.listen_timeout,
      blank_end: PARAM_RESET.blank_end,
      range_limit: PARAM_RESET.range_limit,
      hot_limit: PARAM_RESET.hot_limit,
      skip_max: PARAM_RESET.skip_max
  };

  logic                           strobe_q;
  logic           [SHOT_ID_W-1:0] id_q;
  logic                           enable_q;
  logic                           init_done_q;
  frame_param_t                   shadow_q;

  logic                           open_q;
  logic           [   SPAN_W-1:0] span_q;
  logic           [TIMEOUT_W-1:0] since_q;
  logic           [SHOT_ID_W-1:0] prev_id_q;
  id_flags_t                      seen_q;
  frame_param_t                   param_q;
  logic                           bank_q;
  logic                           overrun_q;

  logic                           open_pulse_q;
  logic                           close_pulse_q;
  logic           [   SPAN_W-1:0] close_span_q;
  kl_shot_flags_t                 close_flags_q;
  logic           [SHOT_ID_W-1:0] missing_add_q;
  logic                           dup_shot_q;
  logic                           id_error_q;

  logic                           span_reached;
  logic                           timed_out;
  logic                           expired;
  logic                           disabled;
  logic                           still_open;

  logic           [SHOT_ID_W-1:0] delta;
  logic                           is_repeat;
  logic                           is_skip;
  logic                           is_id_error;
  logic           [  SHOT_ID_W:0] skip_limit;
  logic           [SHOT_ID_W-1:0] missed;
  logic           [     SPAN_W:0] skip_sum;
  logic           [   SPAN_W-1:0] span_skip;
  logic           [   SPAN_W-1:0] span_shot;

  logic                           compared;
  logic                           shot_close;
  logic                           shot_count;
  logic                           open_new;
  logic                           closing;
  logic           [   SPAN_W-1:0] final_span;

  // Input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q    <= 1'b0;
      id_q        <= '0;
      enable_q    <= 1'b0;
      init_done_q <= 1'b0;
      shadow_q    <= FRAME_PARAM_RESET;
    end else begin
      strobe_q                 <= shot_strobe;
      id_q                     <= shot_id;
      enable_q                 <= enable;
      init_done_q              <= init_done;
      shadow_q.shots_per_frame <= shadow_shots_per_frame;
      shadow_q.listen_timeout  <= shadow_listen_timeout;
      shadow_q.blank_end       <= shadow_blank_end;
      shadow_q.range_limit     <= shadow_range_limit;
      shadow_q.hot_limit       <= shadow_hot_limit;
      shadow_q.skip_max        <= shadow_skip_max;
    end
  end

  // Quiet closes
  // A timeout and a cleared ENABLE at the same edge close a complete frame, so the timeout wins
  // and the short flag stays clear. A LISTEN_TIMEOUT of 0 acts as 1, because the edge of the last
  // strobe always belongs to the frame.
  assign span_reached = span_q >= SPAN_W'(param_q.shots_per_frame);
  assign timed_out = since_q >= param_q.listen_timeout;
  assign expired = open_q & span_reached & timed_out;
  assign disabled = open_q & ~enable_q;
  assign still_open = open_q & ~expired & ~disabled;

  // ID classification
  assign delta = id_q - prev_id_q;
  assign skip_limit = {1'b0, param_q.skip_max} + 1'b1;
  assign is_repeat = delta == '0;
  assign is_skip = (delta > IN_ORDER) & ({1'b0, delta} <= skip_limit);
  assign is_id_error = (delta != IN_ORDER) & ~is_repeat & ~is_skip;
  assign missed = is_skip ? delta - 1'b1 : '0;

  // Span with the missed shots, then with the strobe's own shot
  assign skip_sum = {1'b0, span_q} + (SPAN_W + 1)'(missed);
  assign span_skip = skip_sum[SPAN_W] ? SPAN_MAX : skip_sum[SPAN_W-1:0];
  assign span_shot = (span_skip == SPAN_MAX) ? SPAN_MAX : span_skip + 1'b1;

  // Strobe outcome
  assign compared = strobe_q & still_open;
  assign shot_close = compared & (span_skip >= SPAN_W'(param_q.shots_per_frame));
  assign shot_count = compared & ~shot_close;
  // Behind a full dropped run with no bank free the strobe opens nothing and only closes
  assign open_new = strobe_q & enable_q & init_done_q & open_allowed & (~still_open | shot_close);
  assign closing = expired | disabled | shot_close;
  assign final_span = shot_close ? span_skip : span_q;

  // Frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      span_q    <= '0;
      since_q   <= '0;
      prev_id_q <= '0;
      seen_q    <= '0;
      param_q   <= FRAME_PARAM_RESET;
    end else begin
      open_q <= (still_open & ~shot_close) | open_new;

      if (open_new) begin
        span_q  <= SPAN_W'(1);
        seen_q  <= '0;
        param_q <= shadow_q;
      end else if (shot_count) begin
        span_q <= span_shot;
        seen_q <= seen_q | id_flags_t'({is_repeat, is_skip, is_id_error});
      end

      if (strobe_q) begin
        since_q   <= TIMEOUT_W'(1);
        prev_id_q <= id_q;
      end else if (since_q != SINCE_MAX) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // Open and close pulses with the closing frame context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_pulse_q  <= 1'b0;
      close_pulse_q <= 1'b0;
      close_span_q  <= '0;
      close_flags_q <= '0;
    end else begin
      open_pulse_q  <= open_new;
      close_pulse_q <= closing;
      if (closing) begin
        close_span_q              <= final_span;
        close_flags_q.repeat_seen <= seen_q.repeat_seen;
        close_flags_q.skip_seen   <= seen_q.skip_seen | (shot_close & is_skip);
        close_flags_q.id_error    <= seen_q.id_error;
        close_flags_q.long_span   <= final_span > SPAN_W'(param_q.shots_per_frame);
        close_flags_q.short_frame <= disabled & ~expired;
      end
    end
  end

  // Shot statistics
  // The missed shots of a skip count even when they complete the frame, because they are added
  // to its span.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missing_add_q <= '0;
      dup_shot_q    <= 1'b0;
      id_error_q    <= 1'b0;
    end else begin
      missing_add_q <= compared ? missed : '0;
      dup_shot_q    <= shot_count & is_repeat;
      id_error_q    <= shot_count & is_id_error;
    end
  end

  // Bank and overrun of the open frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q    <= 1'b0;
      overrun_q <= 1'b0;
    end else if (open_pulse_q) begin
      bank_q    <= free_bank;
      overrun_q <= ~free_valid;
    end
  end

  assign frame_bank    = open_pulse_q ? free_bank : bank_q;
  assign frame_overrun = open_pulse_q ? ~free_valid : overrun_q;

  assign frame_open    = open_q;
  assign open_pulse    = open_pulse_q;
  assign close_pulse   = close_pulse_q;
  assign close_span    = close_span_q;
  assign close_flags   = close_flags_q;
  assign blank_end     = param_q.blank_end;
  assign range_limit   = param_q.range_limit;
  assign hot_limit     = param_q.hot_limit;
  assign missing_add   = missing_add_q;
  assign dup_shot      = dup_shot_q;
  assign id_error      = id_error_q;

endmodule
