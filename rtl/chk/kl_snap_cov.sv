// Cover points of the snapshot port, bound into kl_snapshot
module kl_snap_cov (
    input logic clk,
    input logic rst_n,
    input logic first_word,
    input logic busy
);

  c_snap_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) first_word && busy);

endmodule
