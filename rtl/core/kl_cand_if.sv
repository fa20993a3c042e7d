// Ranked candidates and pixel summary from one pixel engine to the candidate store
interface kl_cand_if;
  import kl_pkg::*;

  logic                  cand_valid;
  logic [LANE_W-1:0]     cand_pixel;
  logic [CAND_IDX_W-1:0] cand_rank;
  kl_cand_t              cand;
  logic                  done_valid;
  logic [LANE_W-1:0]     done_pixel;
  kl_pixel_info_t        done_info;

  modport eng(
      output cand_valid, output cand_pixel, output cand_rank, output cand, output done_valid,
      output done_pixel, output done_info
  );
  modport store(
      input cand_valid, input cand_pixel, input cand_rank, input cand, input done_valid,
      input done_pixel, input done_info
  );
endinterface
