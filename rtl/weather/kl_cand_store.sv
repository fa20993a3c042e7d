// Candidate store of one frame: 16 pixels of eight ranked candidates.
// We keep the fields of the fog and rain tests (valid, soft, protected, bin) in flops, so that one
// candidate can be compared against all 128 entries in a cycle. The echo fields go to a 128 x 64
// RAM, which is one register-file macro. Both engines may send in the same cycle while the RAM has
// one write port, so engine 1 writes through a short queue that drains when engine 0 is idle.
module kl_cand_store
  import kl_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
           kl_cand_if.store                                    cand0,
           kl_cand_if.store                                    cand1,
    input  logic                                               clear,
    output logic                                               complete,
    output logic            [      LANES*CANDS-1:0]            entry_valid,
    output logic            [      LANES*CANDS-1:0]            entry_soft,
    output logic            [      LANES*CANDS-1:0]            entry_protect,
    output logic            [      LANES*CANDS-1:0][BIN_W-1:0] entry_bin,
    output kl_pixel_info_t  [            LANES-1:0]            pixel_info,
    input  logic                                               rd_en,
    input  logic            [LANE_W+CAND_IDX_W-1:0]            rd_addr,
    output kl_cand_echo_t                                      rd_echo
);
  localparam int ENTRIES = LANES * CANDS;
  localparam int ENTRY_W = LANE_W + CAND_IDX_W;
  localparam int QUEUE_DEPTH = CANDS;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int ECHO_W = $bits(kl_cand_echo_t);

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    kl_cand_echo_t      echo;
  } store_write_t;

  logic [ENTRY_W-1:0] entry0;
  logic [ENTRY_W-1:0] entry1;
  kl_cand_echo_t echo0;
  kl_cand_echo_t echo1;

  assign entry0 = {cand0.cand_pixel, cand0.cand_rank};
  assign entry1 = {cand1.cand_pixel, cand1.cand_rank};

  // Echo fields of the candidate, peak and sub-bin offset are not kept
  always_comb begin
    echo0 = '{
        bin: cand0.cand.bin,
        range_clamp: cand0.cand.range_clamp,
        protect: cand0.cand.protect,
        cls: cand0.cand.cls,
        rise: cand0.cand.rise,
        width: cand0.cand.width,
        intensity: cand0.cand.intensity,
        range: cand0.cand.range
    };
    echo1 = '{
        bin: cand1.cand.bin,
        range_clamp: cand1.cand.range_clamp,
        protect: cand1.cand.protect,
        cls: cand1.cand.cls,
        rise: cand1.cand.rise,
        width: cand1.cand.width,
        intensity: cand1.cand.intensity,
        range: cand1.cand.range
    };
  end

  logic unused_fields;
  assign unused_fields = ^{cand0.cand.peak, cand0.cand.frac, cand1.cand.peak, cand1.cand.frac};

  // Probe fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      if (clear) begin
        entry_valid <= '0;
      end
      if (cand0.cand_valid) begin
        entry_valid[entry0] <= 1'b1;
      end
      if (cand1.cand_valid) begin
        entry_valid[entry1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand0.cand_valid) begin
      entry_soft[entry0]    <= (cand0.cand.cls == CLASS_SOFT);
      entry_protect[entry0] <= cand0.cand.protect;
      entry_bin[entry0]     <= cand0.cand.bin;
    end
    if (cand1.cand_valid) begin
      entry_soft[entry1]    <= (cand1.cand.cls == CLASS_SOFT);
      entry_protect[entry1] <= cand1.cand.protect;
      entry_bin[entry1]     <= cand1.cand.bin;
    end
  end

  // Pixel summaries
  logic [LANES-1:0] pixel_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pixel_done <= '0;
    end else begin
      if (clear) begin
        pixel_done <= '0;
      end
      if (cand0.done_valid) begin
        pixel_done[cand0.done_pixel] <= 1'b1;
      end
      if (cand1.done_valid) begin
        pixel_done[cand1.done_pixel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand0.done_valid) begin
      pixel_info[cand0.done_pixel] <= cand0.done_info;
    end
    if (cand1.done_valid) begin
      pixel_info[cand1.done_pixel] <= cand1.done_info;
    end
  end

  // Engine 1 write queue. An engine spends thousands of cycles on each pixel, so eight entries hold
  // a whole burst of engine 1 while engine 0 sends its own, and the queue is empty long before the
  // next burst.
  store_write_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_PTR_W-1:0] queue_head;
  logic [QUEUE_PTR_W-1:0] queue_tail;
  logic [QUEUE_PTR_W:0] queue_count;
  logic queue_pop;

  assign queue_pop = (queue_count != '0) && !cand0.cand_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (cand1.cand_valid) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(cand1.cand_valid)
          - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (cand1.cand_valid) begin
      queue[queue_tail] <= '{entry: entry1, echo: echo1};
    end
  end

  // Echo field RAM
  logic                        write_en;
  logic          [ENTRY_W-1:0] write_entry;
  kl_cand_echo_t               write_echo;

  always_comb begin
    write_en    = cand0.cand_valid || queue_pop;
    write_entry = queue[queue_head].entry;
    write_echo  = queue[queue_head].echo;
    if (cand0.cand_valid) begin
      write_entry = entry0;
      write_echo  = echo0;
    end
  end

  // Reads come only after the frame is complete and writes only before, so they never meet.
  kl_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ECHO_W)
  ) u_echo_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_echo),
      .wr_en  (write_en),
      .wr_addr(write_entry),
      .wr_data(write_echo)
  );

  assign complete = (&pixel_done) && (queue_count == '0);

endmodule
