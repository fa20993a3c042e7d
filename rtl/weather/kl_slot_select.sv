// Slot assignment and pixel results, in pixel order, behind the fog and rain walk.
// Once a pixel has been classified, its first four survivors in list order are picked from the flop
// bits, their echo fields are read from the store one per cycle, and the filled slots are put in
// ascending range (ties in list order) on the way into the output register.
module kl_slot_select
  import kl_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic           [             LANE_W:0] pixels_done,
    input  logic           [      LANES*CANDS-1:0] entry_valid,
    input  logic           [      LANES*CANDS-1:0] suppress,
    input  logic           [      LANES*CANDS-1:0] relabel,
    input  kl_pixel_info_t [            LANES-1:0] pixel_info,
    input  logic                                   no_prev,
    output logic                                   rd_en,
    output logic           [LANE_W+CAND_IDX_W-1:0] rd_addr,
    input  kl_cand_echo_t                          rd_echo,
    output logic                                   out_valid,
    input  logic                                   out_ready,
    output kl_pixel_rec_t                          out_rec,
    output logic                                   frame_taken
);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int COUNT_W = $clog2(CANDS + 1);

  // Survivors of the next pixel
  logic [LANE_W:0] next_pixel;
  logic [CANDS-1:0] pixel_valid;
  logic [CANDS-1:0] pixel_suppress;
  logic [CANDS-1:0] pixel_relabel;
  logic [CANDS-1:0] survive;
  logic [SLOTS-1:0][CAND_IDX_W-1:0] pick_rank;
  logic [SLOTS-1:0] pick_relabel;
  logic [COUNT_W-1:0] survive_count;
  logic [COUNT_W-1:0] suppress_count;

  always_comb begin
    pixel_valid    = entry_valid[next_pixel[LANE_W-1:0]*CANDS+:CANDS];
    pixel_suppress = suppress[next_pixel[LANE_W-1:0]*CANDS+:CANDS];
    pixel_relabel  = relabel[next_pixel[LANE_W-1:0]*CANDS+:CANDS];
    survive        = pixel_valid & ~pixel_suppress;
  end

  always_comb begin
    survive_count  = '0;
    suppress_count = '0;
    pick_rank      = '0;
    pick_relabel   = '0;
    for (int rank = 0; rank < CANDS; rank++) begin
      if (survive[rank] && (survive_count < COUNT_W'(SLOTS))) begin
        pick_rank[survive_count[SLOT_W-1:0]]    = CAND_IDX_W'(rank);
        pick_relabel[survive_count[SLOT_W-1:0]] = pixel_relabel[rank];
      end
      survive_count  = survive_count + COUNT_W'(survive[rank]);
      suppress_count = suppress_count + COUNT_W'(pixel_valid[rank] && pixel_suppress[rank]);
    end
  end

  // Fetch stage
  logic                                       fetch_valid;
  logic          [LANE_W-1:0]                 fetch_pixel;
  logic          [ SLOTS-1:0][CAND_IDX_W-1:0] fetch_rank;
  logic          [ SLOTS-1:0]                 fetch_relabel;
  logic          [  SLOT_W:0]                 fetch_count;
  logic                                       fetch_overflow;
  logic          [       3:0]                 fetch_suppressed;
  logic          [  SLOT_W:0]                 fetch_issue;
  logic                                       land_valid;
  logic          [SLOT_W-1:0]                 land_slot;
  kl_cand_echo_t [ SLOTS-1:0]                 fetch_echo;
  logic                                       fetch_full;
  logic                                       fetch_move;
  logic                                       launch;

  assign fetch_full = fetch_valid && (fetch_issue == fetch_count) && !land_valid;
  assign fetch_move = fetch_full && (!out_valid || out_ready);
  assign launch = (next_pixel < (LANE_W + 1)'(LANES)) && (pixels_done > next_pixel)
      && (!fetch_valid || fetch_move);
  assign frame_taken = out_valid && out_ready && (out_rec.pixel == LANE_W'(LANES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pixel  <= '0;
      fetch_valid <= 1'b0;
      fetch_issue <= '0;
      land_valid  <= 1'b0;
    end else begin
      land_valid <= rd_en;
      if (rd_en) begin
        fetch_issue <= fetch_issue + 1'b1;
      end
      if (fetch_move) begin
        fetch_valid <= 1'b0;
      end
      if (launch) begin
        fetch_valid <= 1'b1;
        fetch_issue <= '0;
        next_pixel  <= next_pixel + 1'b1;
      end
      if (frame_taken) begin
        next_pixel <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      fetch_pixel <= next_pixel[LANE_W-1:0];
      fetch_rank <= pick_rank;
      fetch_relabel <= pick_relabel;
      fetch_count      <= (survive_count > COUNT_W'(SLOTS)) ? (SLOT_W + 1)'(SLOTS) :
          (SLOT_W + 1)'(survive_count);
      fetch_overflow <= survive_count > COUNT_W'(SLOTS);
      fetch_suppressed <= 4'(suppress_count);
    end
  end

  // Echo reads, one per filled slot
  assign rd_en   = fetch_valid && (fetch_issue != fetch_count);
  assign rd_addr = {fetch_pixel, fetch_rank[fetch_issue[SLOT_W-1:0]]};

  always_ff @(posedge clk) begin
    if (rd_en) begin
      land_slot <= fetch_issue[SLOT_W-1:0];
    end
    if (land_valid) begin
      fetch_echo[land_slot] <= rd_echo;
    end
  end

  // Range order
  logic [SLOTS-1:0] slot_filled;
  logic [SLOTS-1:0][SLOT_W-1:0] slot_place;
  kl_echo_t [SLOTS-1:0] sorted_echo;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_filled[slot] = (SLOT_W + 1)'(slot) < fetch_count;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_place[slot] = '0;
      for (int other = 0; other < SLOTS; other++) begin
        if (other != slot && slot_filled[other]) begin
          if ((fetch_echo[other].range < fetch_echo[slot].range)
              || ((fetch_echo[other].range == fetch_echo[slot].range) && (other < slot))) begin
            slot_place[slot] = slot_place[slot] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    sorted_echo = '0;
    for (int place = 0; place < SLOTS; place++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_filled[slot] && (slot_place[slot] == SLOT_W'(place))) begin
          sorted_echo[place] = '{
              bin: fetch_echo[slot].bin,
              range_clamp: fetch_echo[slot].range_clamp,
              protect: fetch_echo[slot].protect,
              valid: 1'b1,
              cls: fetch_relabel[slot] ? CLASS_UNCERTAIN : fetch_echo[slot].cls,
              rise: fetch_echo[slot].rise,
              width: fetch_echo[slot].width,
              intensity: fetch_echo[slot].intensity,
              range: fetch_echo[slot].range
          };
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (fetch_move) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_rec <= '0;
    end else if (fetch_move) begin
      out_rec.pixel      <= fetch_pixel;
      out_rec.echo_count <= 3'(fetch_count);
      out_rec.overflow   <= fetch_overflow;
      out_rec.ambient    <= pixel_info[fetch_pixel].ambient;
      out_rec.suppressed <= fetch_suppressed;
      out_rec.pileup     <= pixel_info[fetch_pixel].pileup;
      out_rec.no_prev    <= no_prev;
      out_rec.slots      <= sorted_echo;
    end
  end

endmodule
