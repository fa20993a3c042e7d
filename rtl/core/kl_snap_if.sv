// Raw bank words of each pixel as pass 1 reads them, for the snapshot packer
interface kl_snap_if;
  import kl_pkg::*;

  logic [ENGINES-1:0]                   valid;
  logic [ENGINES-1:0][LANE_W-1:0]       pixel;
  logic [ENGINES-1:0][WORD_ADDR_W-1:0]  word;
  logic [ENGINES-1:0][WORD_W-1:0]       data;

  modport eng(output valid, output pixel, output word, output data);
  modport pack(input valid, input pixel, input word, input data);
endinterface
