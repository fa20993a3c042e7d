// Cover points of a pixel engine, bound into kl_engine
module kl_engine_cov
  import kl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             coates_valid,
    input logic             coates_cutoff,
    input logic             cut,
    input logic             list_insert,
    input logic [CANDS-1:0] list_valid
);

  // First cut-off bin of a pixel
  c_pileup_cutoff :
  cover property (@(posedge clk) disable iff (!rst_n) coates_valid && coates_cutoff && !cut);

  // A ninth candidate meets a full list
  c_list_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) list_insert && list_valid[CANDS-1]);

endmodule
