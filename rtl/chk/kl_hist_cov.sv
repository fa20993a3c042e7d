// Cover points of one accumulator lane, bound into kl_hist_lane
module kl_hist_cov
  import kl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             read_valid,
    input logic             read_bank,
    input logic             read_near,
    input logic             read_far,
    input logic             modify_valid,
    input logic [CNT_W-1:0] modify_count
);

  // Same word as the event one back (forwarded write) or two back (held copy)
  c_hazard_near_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && !read_bank && read_near);

  c_hazard_near_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && read_bank && read_near);

  c_hazard_far_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_bank && read_far && !read_near);

  c_hazard_far_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_bank && read_far && !read_near);

  // Saturation
  c_bin_saturate :
  cover property (@(posedge clk) disable iff (!rst_n)
      modify_valid && (modify_count == CNT_MAX - 1'b1));

  c_bin_hold :
  cover property (@(posedge clk) disable iff (!rst_n) modify_valid && (modify_count == CNT_MAX));

endmodule
