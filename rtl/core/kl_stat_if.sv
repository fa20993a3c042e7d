// Statistics and interrupt events into the register file
interface kl_stat_if;
  import kl_pkg::*;

  logic [LANES-1:0]           drop_valid;
  kl_drop_e [LANES-1:0]       drop_reason;
  logic                       hot_set;
  logic [SHOT_ID_W-1:0]       missing_add;
  logic                       dup_shot;
  logic                       id_error;
  logic                       frame_opened;
  logic                       frame_dropped;
  logic                       bin_saturated;
  logic                       fog_suppressed;
  logic                       rain_suppressed;
  logic                       frame_done;
  logic [FRAME_W-1:0]         frame_done_number;
  logic                       snap_done;

  modport ingest(
      output drop_valid, output drop_reason, output hot_set, output missing_add, output dup_shot,
      output id_error
  );
  modport seq(output frame_opened, output frame_dropped);
  modport hist(output bin_saturated);
  modport weather(output fog_suppressed, output rain_suppressed);
  modport fmt(output frame_done, output frame_done_number, output snap_done);
  modport regs(
      input drop_valid, input drop_reason, input hot_set, input missing_add, input dup_shot,
      input id_error, input frame_opened, input frame_dropped, input bin_saturated,
      input fog_suppressed, input rain_suppressed, input frame_done, input frame_done_number,
      input snap_done
  );
endinterface
