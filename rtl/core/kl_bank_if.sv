// Idle-bank read and clear port of one pixel engine
interface kl_bank_if;
  import kl_pkg::*;

  logic                   req_valid;
  logic [LANE_W-1:0]      req_lane;
  logic                   req_bank;
  logic [WORD_ADDR_W-1:0] req_word;
  logic                   rsp_valid;
  logic [WORD_W-1:0]      rsp_data;

  modport eng(
      output req_valid, output req_lane, output req_bank, output req_word, input rsp_valid,
      input rsp_data
  );
  modport mem(
      input req_valid, input req_lane, input req_bank, input req_word, output rsp_valid,
      output rsp_data
  );
  modport mon(
      input req_valid, input req_lane, input req_bank, input req_word, input rsp_valid,
      input rsp_data
  );
endinterface
