// Fog and rain tests over the 128 entries of a complete frame, one entry per cycle.
// Stage 1 picks the entry and its two-bin window, stage 2 compares the window against every valid
// soft entry of the frame and against the pixel's row of the previous-frame memory, and stage 3
// counts the pixels that hit and writes the entry's suppress and relabel bits. Each row of the
// previous-frame memory is rewritten as soon as its pixel has been probed, so that the memory holds
// this frame once the walk ends.
module kl_fog_rain
  import kl_pkg::*;
#(
    parameter int WEATHER_EN = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic                              clear,
    input  logic                              prev_valid,
    input  logic [            4:0]            fog_k,
    input  logic [LANES*CANDS-1:0]            entry_valid,
    input  logic [LANES*CANDS-1:0]            entry_soft,
    input  logic [LANES*CANDS-1:0]            entry_protect,
    input  logic [LANES*CANDS-1:0][BIN_W-1:0] entry_bin,
    output logic [LANES*CANDS-1:0]            suppress,
    output logic [LANES*CANDS-1:0]            relabel,
    output logic [       LANE_W:0]            pixels_done,
    output logic                              fog_suppressed,
    output logic                              rain_suppressed
);
  localparam int ENTRIES = LANES * CANDS;
  localparam int ENTRY_W = LANE_W + CAND_IDX_W;
  localparam int WINDOW_W = BIN_W + 1;
  localparam int NEAR_BINS = 2;
  localparam int ROW_W = CANDS * (BIN_W + 1);

  // Previous-frame row: soft-valid bit and bin of each rank
  typedef struct packed {
    logic             is_soft;
    logic [BIN_W-1:0] bin;
  } prev_entry_t;

  // Walk
  logic               walk_active;
  logic [ENTRY_W-1:0] walk_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_entry  <= '0;
    end else if (clear) begin
      walk_active <= 1'b0;
      walk_entry  <= '0;
    end else if (start) begin
      walk_active <= 1'b1;
      walk_entry  <= '0;
    end else if (walk_active) begin
      walk_entry <= walk_entry + 1'b1;
      if (walk_entry == ENTRY_W'(ENTRIES - 1)) begin
        walk_active <= 1'b0;
      end
    end
  end

  // Stage 1: entry and window
  logic                s1_valid;
  logic [ ENTRY_W-1:0] s1_entry;
  logic                s1_soft;
  logic                s1_protect;
  logic [   BIN_W-1:0] s1_bin;
  logic [WINDOW_W-1:0] s1_low;
  logic [WINDOW_W-1:0] s1_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= walk_active && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_active) begin
      s1_entry <= walk_entry;
      s1_soft <= entry_valid[walk_entry] && entry_soft[walk_entry];
      s1_protect <= entry_protect[walk_entry];
      s1_bin <= entry_bin[walk_entry];
      s1_low     <= (entry_bin[walk_entry] >= BIN_W'(NEAR_BINS)) ?
          WINDOW_W'(entry_bin[walk_entry]) - WINDOW_W'(NEAR_BINS) : '0;
      s1_high <= WINDOW_W'(entry_bin[walk_entry]) + WINDOW_W'(NEAR_BINS);
    end
  end

  // Stage 2 and 3 registers
  logic               s2_valid;
  logic [ENTRY_W-1:0] s2_entry;
  logic               s2_soft;
  logic               s2_protect;
  logic               fog;
  logic               rain;
  logic               drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !clear;
    end
  end

  if (WEATHER_EN != 0) begin : g_weather
    logic        [LANES-1:0] pixel_hit;
    logic                    prev_hit;
    prev_entry_t [CANDS-1:0] prev_row;
    logic        [ROW_W-1:0] prev_row_bits;
    prev_entry_t [CANDS-2:0] row_collect;
    prev_entry_t [CANDS-1:0] row_write;
    logic        [ LANE_W:0] hit_count;
    logic        [LANES-1:0] s2_pixel_hit;
    logic                    s2_prev_hit;

    // Previous-frame memory
    kl_ram_1r1w #(
        .DEPTH(LANES),
        .WIDTH(ROW_W)
    ) u_prev_ram (
        .clk    (clk),
        .rd_en  (walk_active),
        .rd_addr(walk_entry[ENTRY_W-1:CAND_IDX_W]),
        .rd_data(prev_row_bits),
        .wr_en  (s1_valid && (s1_entry[CAND_IDX_W-1:0] == CAND_IDX_W'(CANDS - 1))),
        .wr_addr(s1_entry[ENTRY_W-1:CAND_IDX_W]),
        .wr_data(row_write)
    );

    assign prev_row = prev_row_bits;

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        row_collect[s1_entry[CAND_IDX_W-1:0]] <= '{is_soft: s1_soft, bin: s1_bin};
      end
    end

    always_comb begin
      row_write[CANDS-2:0] = row_collect;
      row_write[CANDS-1]   = '{is_soft: s1_soft, bin: s1_bin};
    end

    // Fog window against the whole frame
    always_comb begin
      for (int pixel = 0; pixel < LANES; pixel++) begin
        pixel_hit[pixel] = 1'b0;
        for (int rank = 0; rank < CANDS; rank++) begin
          if (entry_valid[pixel*CANDS+rank] && entry_soft[pixel*CANDS+rank]
              && (WINDOW_W'(entry_bin[pixel*CANDS+rank]) >= s1_low)
              && (WINDOW_W'(entry_bin[pixel*CANDS+rank]) <= s1_high)) begin
            pixel_hit[pixel] = 1'b1;
          end
        end
      end
    end

    // Rain window against the pixel's previous frame
    always_comb begin
      prev_hit = 1'b0;
      for (int rank = 0; rank < CANDS; rank++) begin
        if (prev_row[rank].is_soft && (WINDOW_W'(prev_row[rank].bin) >= s1_low)
            && (WINDOW_W'(prev_row[rank].bin) <= s1_high)) begin
          prev_hit = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        s2_pixel_hit <= pixel_hit;
        s2_prev_hit  <= prev_hit;
      end
    end

    // Stage 3: layer size
    always_comb begin
      hit_count = '0;
      for (int pixel = 0; pixel < LANES; pixel++) begin
        hit_count = hit_count + (LANE_W + 1)'(s2_pixel_hit[pixel]);
      end
    end

    assign fog  = s2_soft && (hit_count >= fog_k);
    assign rain = s2_soft && !fog && prev_valid && !s2_prev_hit;
    assign drop = (fog || rain) && !s2_protect;

  end else begin : g_plain
    assign fog  = 1'b0;
    assign rain = 1'b0;
    assign drop = s2_soft && !s2_protect;

    logic unused_plain;
    assign unused_plain = ^{prev_valid, fog_k, s1_low, s1_high, s1_bin};
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_entry   <= s1_entry;
      s2_soft    <= s1_soft;
      s2_protect <= s1_protect;
    end
  end

  // Results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      suppress        <= '0;
      relabel         <= '0;
      pixels_done     <= '0;
      fog_suppressed  <= 1'b0;
      rain_suppressed <= 1'b0;
    end else if (clear) begin
      suppress        <= '0;
      relabel         <= '0;
      pixels_done     <= '0;
      fog_suppressed  <= 1'b0;
      rain_suppressed <= 1'b0;
    end else begin
      fog_suppressed  <= s2_valid && fog && !s2_protect;
      rain_suppressed <= s2_valid && rain && !s2_protect;
      if (s2_valid) begin
        suppress[s2_entry] <= drop;
        relabel[s2_entry]  <= (WEATHER_EN != 0) && s2_soft && !fog && !prev_valid;
        if (s2_entry[CAND_IDX_W-1:0] == CAND_IDX_W'(CANDS - 1)) begin
          pixels_done <= pixels_done + 1'b1;
        end
      end
    end
  end

endmodule
