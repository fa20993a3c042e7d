// Cover points of the record formatter, bound into kl_record
module kl_record_cov (
    input logic clk,
    input logic rst_n,
    input logic fifo_full,
    input logic rec_tvalid,
    input logic rec_tready
);

  c_out_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full && rec_tvalid && !rec_tready);

endmodule
