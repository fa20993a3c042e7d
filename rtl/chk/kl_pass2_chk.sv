// Assertions on pass 2 of a pixel engine
module kl_pass2_chk
  import kl_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pass_valid,
    input logic                      pass_ready,
    input logic                      pass_buffer,
    input logic     [    LANE_W-1:0] pass_pixel,
    input logic     [   FLOOR_W-1:0] pass_floor,
    input logic     [    SQRT_W-1:0] pass_noise,
    input logic     [       Y_W-1:0] pass_threshold,
    input logic                      rd_en,
    input logic                      rd_buffer,
    input logic     [     BIN_W-1:0] rd_addr,
    input logic                      release_valid,
    input logic                      release_buffer,
    input logic                      cand_valid,
    input logic     [    LANE_W-1:0] cand_pixel,
    input logic     [CAND_IDX_W-1:0] cand_rank,
    input kl_cand_t                  cand,
    input logic                      done_valid,
    input logic     [    LANE_W-1:0] done_pixel,
    input logic                      found_valid,
    input logic                      end_valid,
    input logic                      list_clear,
    input logic     [  CAND_IDX_W:0] list_count,
    input logic     [           1:0] ctx_busy
);
  localparam int GAP = WINDOW_HALF;
  localparam int OUTSTANDING_W = 2;

  logic take;
  logic holding;
  logic [1:0] owned;
  logic [$clog2(GAP+2)-1:0] idle_reads;
  logic seen_read;
  logic [CAND_IDX_W:0] sent;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [LANE_W-1:0] pixel_queue[2];
  logic [BIN_W:0] reads;
  logic queue_tail;
  logic [Y_W+2:0] cand_key;
  logic [Y_W+2:0] prev_key;
  logic [BIN_W-1:0] prev_bin;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign take = pass_valid && pass_ready;

  // Hand-over
  a_valid_holds :
  assert property (pass_valid && !pass_ready |=> pass_valid);
  a_fields_hold :
  assert property (pass_valid && !pass_ready |=> $stable(
      {pass_buffer, pass_pixel, pass_floor, pass_noise, pass_threshold}
  ));
  a_no_ready_while_reading :
  assert property (rd_en |-> !pass_ready);

  // Buffer ownership: reads only from a buffer handed over and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (take && pass_buffer == b[0]) begin
          owned[b] <= 1'b1;
        end else if (release_valid && release_buffer == b[0]) begin
          owned[b] <= 1'b0;
        end
      end
    end
  end

  a_read_owned :
  assert property (rd_en |-> owned[rd_buffer]);
  a_release_owned :
  assert property (release_valid |-> owned[release_buffer]);
  a_take_free :
  assert property (take |-> !owned[pass_buffer]);
  a_reads_in_order :
  assert property (rd_en && rd_addr != BIN_W'(BINS - 1) |=> rd_en && rd_addr == $past(
      rd_addr
  ) + 1'b1 && rd_buffer == $past(
      rd_buffer
  ));
  a_first_read :
  assert property (take |=> rd_en && rd_addr == '0 && rd_buffer == $past(pass_buffer));
  a_release_after_last_read :
  assert property (rd_en && rd_addr == BIN_W'(BINS - 1) |=> release_valid && !rd_en
      && release_buffer == $past(
      rd_buffer
  ));
  a_release_only_after_read :
  assert property (release_valid |-> $past(rd_en && rd_addr == BIN_W'(BINS - 1)));

  // Reads per pixel, and the empty slots that separate two pixels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
      idle_reads <= '0;
      seen_read <= 1'b0;
    end else begin
      if (take) begin
        reads <= '0;
      end else if (rd_en) begin
        reads <= reads + 1'b1;
      end
      if (rd_en) begin
        idle_reads <= '0;
        seen_read  <= 1'b1;
      end else if (idle_reads != '1) begin
        idle_reads <= idle_reads + 1'b1;
      end
    end
  end

  a_reads_per_pixel :
  assert property (take && seen_read |-> reads == (BIN_W + 1)'(BINS));
  a_gap :
  assert property (rd_en && !$past(rd_en) && seen_read |-> int'($past(idle_reads)) >= GAP - 1);

  // The list is held from the end of a pixel until its summary has gone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding <= 1'b0;
    end else if (end_valid) begin
      holding <= 1'b1;
    end else if (list_clear) begin
      holding <= 1'b0;
    end
  end

  a_no_insert_while_held :
  assert property (holding |-> !found_valid);
  a_no_end_while_held :
  assert property (holding |-> !end_valid);
  a_list_bound :
  assert property (list_count <= (CAND_IDX_W + 1)'(CANDS));

  // Candidate store port: ranks in order, then one summary per pixel, pixels in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (done_valid) begin
      sent <= '0;
    end else if (cand_valid) begin
      sent <= sent + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(take) - OUTSTANDING_W'(done_valid);
    end
  end

  assign queue_tail = outstanding[0] && !done_valid;

  always_ff @(posedge clk) begin
    if (done_valid) begin
      pixel_queue[0] <= pixel_queue[1];
    end
    if (take) begin
      pixel_queue[queue_tail] <= pass_pixel;
    end
  end

  a_not_both :
  assert property (!(cand_valid && done_valid));
  a_rank_order :
  assert property (cand_valid |-> {1'b0, cand_rank} == sent);
  a_rank_bound :
  assert property (cand_valid |-> sent < (CAND_IDX_W + 1)'(CANDS));
  a_outstanding_bound :
  assert property (outstanding <= 2'd2);
  a_done_outstanding :
  assert property (done_valid |-> outstanding != '0);
  a_cand_outstanding :
  assert property (cand_valid |-> outstanding != '0);
  a_cand_pixel :
  assert property (cand_valid |-> cand_pixel == pixel_queue[0]);
  a_done_pixel :
  assert property (done_valid |-> done_pixel == pixel_queue[0]);
  a_contexts :
  assert property (OUTSTANDING_W'($countones(ctx_busy)) <= outstanding);

  // Candidate fields within their ranges
  a_frac_range :
  assert property (cand_valid |-> cand.frac >= -128 && cand.frac <= 128);
  a_clamp_value :
  assert property (cand_valid && cand.range_clamp |-> cand.range == '0 || cand.range == '1);
  a_peak_positive :
  assert property (cand_valid |-> cand.peak != '0 && Y_W'(cand.intensity) <= cand.peak);
  a_class_known :
  assert property (cand_valid |-> cand.cls != CLASS_NONE);
  a_rise_width :
  assert property (cand_valid |-> cand.rise >= 1 && cand.rise <= MEAS_W'(WINDOW_HALF + 1)
      && cand.width >= 1);

  // List order: key never rises, and equal keys go up in bin
  function automatic logic [Y_W+2:0] key_of(input logic protect, input kl_class_e cls,
                                            input logic [Y_W-1:0] peak);
    logic [1:0] rank;
    case (cls)
      CLASS_HARD: rank = 2'd2;
      CLASS_UNCERTAIN: rank = 2'd1;
      default: rank = 2'd0;
    endcase
    return {protect, rank, peak};
  endfunction

  assign cand_key = key_of(cand.protect, cand.cls, cand.peak);

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      prev_key <= cand_key;
      prev_bin <= cand.bin;
    end
  end

  a_list_order :
  assert property (cand_valid && cand_rank != '0 |-> cand_key < prev_key
      || cand_key == prev_key && cand.bin > prev_bin);

  // Liveness: a pixel handed over is summarized in bounded time
  a_done_follows :
  assert property (take |-> ##[1:2*BINS+400] done_valid);

endmodule
