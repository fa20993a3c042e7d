// Raw bank words of a pixel as pass 1 of one engine reads them, for the snapshot packer
interface kl_snap_if;
  import kl_pkg::*;

  logic                   valid;
  logic [LANE_W-1:0]      pixel;
  logic [WORD_ADDR_W-1:0] word;
  logic [WORD_W-1:0]      data;

  modport eng(output valid, output pixel, output word, output data);
  modport pack(input valid, input pixel, input word, input data);
endinterface
