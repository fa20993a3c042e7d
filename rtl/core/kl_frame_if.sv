// Frame open and close between the shot tracker and the frame sequencer
interface kl_frame_if;
  import kl_pkg::*;

  // Sequencer side: the bank a frame opening now would take, and whether a strobe may open one
  logic                               free_valid;
  logic                               free_bank;
  logic                               open_allowed;

  // Tracker side
  logic                               open;
  kl_param_t                          open_param;
  logic                               open_first;
  logic                               close;
  logic [SPAN_W-1:0]                  close_span;
  kl_shot_flags_t                     close_flags;
  logic [LANES-1:0][STAT_W-1:0]       close_drops;
  logic [LANES-1:0]                   close_hot;
  logic                               frame_open;
  logic [BANKS-1:0]                   ingest_busy;

  modport seq(
      output free_valid, output free_bank, output open_allowed, input open, input open_param,
      input open_first, input close, input close_span,
      input close_flags, input close_drops, input close_hot, input frame_open, input ingest_busy
  );
  modport trk(
      input free_valid, input free_bank, input open_allowed, output open, output open_param,
      output open_first, output close, output close_span,
      output close_flags, output close_drops, output close_hot, output frame_open,
      output ingest_busy
  );
  modport mon(
      input free_valid, input free_bank, input open_allowed, input open, input open_param,
      input open_first, input close, input close_span,
      input close_flags, input close_drops, input close_hot, input frame_open, input ingest_busy
  );
endinterface
