// Cover points of the ingest unit, bound into kl_ingest
module kl_ingest_cov
  import kl_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic     [LANES-1:0] drop_valid,
    input kl_drop_e [LANES-1:0] drop_reason,
    input logic     [LANES-1:0] fifo_full,
    input logic     [LANES-1:0] hot_set,
    input logic                 dup_shot,
    input logic                 id_error,
    input logic                 compared,
    input logic                 is_skip,
    input logic                 shot_close,
    input logic                 expired,
    input logic                 disabled
);

  logic [DROP_REASONS-1:0] dropped;

  // Drops of any lane by reason
  always_comb begin
    dropped = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (drop_valid[lane]) begin
        dropped[drop_reason[lane]] = 1'b1;
      end
    end
  end

  c_drop_parity :
  cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_PARITY]);

  c_drop_window :
  cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_WINDOW]);

  c_drop_hot :
  cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_HOT]);

  c_drop_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_OVERRUN]);

  c_drop_fifo :
  cover property (@(posedge clk) disable iff (!rst_n) dropped[DROP_FIFO]);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) |fifo_full);

  c_hot_masked :
  cover property (@(posedge clk) disable iff (!rst_n) |hot_set);

  // Shot IDs
  c_shot_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) dup_shot);

  c_shot_skip :
  cover property (@(posedge clk) disable iff (!rst_n) compared && is_skip);

  c_shot_id_error :
  cover property (@(posedge clk) disable iff (!rst_n) id_error);

  // Frame closes
  c_close_count :
  cover property (@(posedge clk) disable iff (!rst_n) shot_close);

  c_close_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) expired);

  c_close_enable :
  cover property (@(posedge clk) disable iff (!rst_n) disabled && !expired);

endmodule
