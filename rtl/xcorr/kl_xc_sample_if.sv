// Second-stage events of every lane, raw as they came in, offered to the monitor
interface kl_xc_sample_if #(
    parameter int LANES = 16
);
  import kl_xc_pkg::*;

  logic [LANES-1:0]              valid;
  logic [LANES-1:0][XC_TS_W-1:0] raw_time;

  modport lane(output valid, output raw_time);
  modport mon(input valid, input raw_time);
endinterface
