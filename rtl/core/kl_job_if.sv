// Pixel jobs from the frame sequencer to one pixel engine
interface kl_job_if;
  import kl_pkg::*;

  logic              valid;
  logic              ready;
  logic [LANE_W-1:0] pixel;
  logic              bank;
  logic              last;
  logic              read_done;

  modport seq(output valid, output pixel, output bank, output last, input ready, input read_done);
  modport eng(input valid, input pixel, input bank, input last, output ready, output read_done);
  modport mon(input valid, input pixel, input bank, input last, input ready, input read_done);
endinterface
