// Pass 1 to pass 2 hand-over of one pixel inside a pixel engine
interface kl_pass_if;
  import kl_pkg::*;

  localparam int GAIN_W = 8;  // gain code, N/D in UQ6.2

  // Pixel hand-over
  logic               valid;
  logic               ready;
  logic [LANE_W-1:0]  pixel;
  logic               buffer;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic               last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FLOOR_W-1:0] floor_level;
  logic [SQRT_W-1:0]  noise;
  logic [Y_W-1:0]     threshold;
  kl_pixel_info_t     info;

  // Working buffer read port of pass 2, one cycle latency
  logic               rd_en;
  logic               rd_buffer;
  logic [BIN_W-1:0]   rd_addr;
  logic [C_W-1:0]     rd_data;
  logic [GAIN_W-1:0]  rd_gain;

  // Pass 2 has finished with its buffer
  logic               release_valid;
  logic               release_buffer;

  modport p1(
      output valid, output pixel, output buffer, output last, output floor_level, output noise,
      output threshold, output info, input ready, input release_valid, input release_buffer
  );
  modport p2(
      input valid, input pixel, input buffer, input last, input floor_level, input noise,
      input threshold, input info, output ready, output rd_en, output rd_buffer, output rd_addr,
      input rd_data, input rd_gain, output release_valid, output release_buffer
  );
  modport buf_(input rd_en, input rd_buffer, input rd_addr, output rd_data, output rd_gain);
endinterface
