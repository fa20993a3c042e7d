// One lane of the histogram accumulator: two banks of four-bin words, each in its own 1R1W RAM.
// An event is registered, its word is read (stage 1), the bin is incremented with saturation
// (stage 2) and the word is written back (stage 3). Hazards are found on the word address, and the
// newest value in flight is forwarded, so a burst on one bin or word takes one event per cycle.
// The same RAM ports also serve the initial clear and the read-and-clear of the idle bank.
module kl_hist_lane #(
    parameter  int BINS       = kl_pkg::BINS,
    localparam int BANK_WORDS = BINS / kl_pkg::BINS_PER_WORD,
    localparam int ADDR_W     = $clog2(BANK_WORDS),
    localparam int BIN_ADDR_W = $clog2(BINS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Events
    input  logic                      evt_valid,
    input  logic [    BIN_ADDR_W-1:0] evt_bin,
    input  logic                      evt_bank,
    output logic [ kl_pkg::BANKS-1:0] busy,
    output logic                      saturated,
    // Initial clear
    input  logic                      init_valid,
    input  logic [        ADDR_W-1:0] init_word,
    // Read and clear
    input  logic                      clear_valid,
    input  logic                      clear_bank,
    input  logic [        ADDR_W-1:0] clear_word,
    output logic [kl_pkg::WORD_W-1:0] clear_data
);
  import kl_pkg::*;

  localparam int FIELD_W = $clog2(BINS_PER_WORD);

  // Stage 1, read
  logic               read_valid;
  logic               read_bank;
  logic [ ADDR_W-1:0] read_word;
  logic [FIELD_W-1:0] read_field;
  logic               read_near;
  logic               read_far;

  // Stage 2, modify
  logic               modify_valid;
  logic               modify_bank;
  logic [ ADDR_W-1:0] modify_word;
  logic [FIELD_W-1:0] modify_field;
  logic               modify_from_write;
  logic               modify_from_held;
  logic [ WORD_W-1:0] modify_base;
  logic [  CNT_W-1:0] modify_count;
  logic [  CNT_W-1:0] modify_next;
  logic [ WORD_W-1:0] modify_data;

  // Stage 3, write
  logic               write_valid;
  logic               write_bank;
  logic [ ADDR_W-1:0] write_word;
  logic [ WORD_W-1:0] write_data;
  logic [ WORD_W-1:0] held_data;

  // Read and clear
  logic               clear_valid_q;
  logic               clear_bank_q;
  logic [ ADDR_W-1:0] clear_word_q;

  // RAM ports
  logic [  BANKS-1:0] ram_rd_en;
  logic [  BANKS-1:0] ram_wr_en;
  logic [ ADDR_W-1:0] ram_rd_addr       [BANKS];
  logic [ ADDR_W-1:0] ram_wr_addr       [BANKS];
  logic [ WORD_W-1:0] ram_wr_data       [BANKS];
  logic [ WORD_W-1:0] ram_rd_data       [BANKS];

  // Stage 1 register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= evt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_valid) begin
      read_bank  <= evt_bank;
      read_word  <= evt_bin[BIN_ADDR_W-1:FIELD_W];
      read_field <= evt_bin[FIELD_W-1:0];
    end
  end

  // Hazards against the two older events
  // The older one is written back while this read is issued, so the RAM gives X and its word is
  // taken from the held copy in the next cycle.
  assign read_near = modify_valid && (modify_bank == read_bank) && (modify_word == read_word);
  assign read_far  = write_valid && (write_bank == read_bank) && (write_word == read_word);

  // Stage 2 register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      modify_valid      <= 1'b0;
      modify_from_write <= 1'b0;
      modify_from_held  <= 1'b0;
    end else begin
      modify_valid      <= read_valid;
      modify_from_write <= read_valid && read_near;
      modify_from_held  <= read_valid && read_far && !read_near;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      modify_bank  <= read_bank;
      modify_word  <= read_word;
      modify_field <= read_field;
    end
  end

  // Merge and increment
  always_comb begin
    if (modify_from_write) begin
      modify_base = write_data;
    end else if (modify_from_held) begin
      modify_base = held_data;
    end else begin
      modify_base = ram_rd_data[modify_bank];
    end
  end

  assign modify_count = modify_base[modify_field*CNT_W+:CNT_W];
  assign modify_next  = (modify_count == CNT_MAX) ? modify_count : modify_count + 1'b1;

  always_comb begin
    modify_data = modify_base;
    modify_data[modify_field*CNT_W+:CNT_W] = modify_next;
  end

  // Stage 3 register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      saturated   <= 1'b0;
    end else begin
      write_valid <= modify_valid;
      saturated   <= modify_valid && (modify_count == CNT_MAX - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid) begin
      write_bank <= modify_bank;
      write_word <= modify_word;
      write_data <= modify_data;
    end
  end

  // Copy of the word written in the previous cycle
  always_ff @(posedge clk) begin
    if (write_valid) begin
      held_data <= write_data;
    end
  end

  // Events in flight per bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_busy
    assign busy[bank] = (read_valid && (read_bank == 1'(bank)))
        || (modify_valid && (modify_bank == 1'(bank)))
        || (write_valid && (write_bank == 1'(bank)));
  end

  // Read and clear, zero written one cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= clear_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_valid) begin
      clear_bank_q <= clear_bank;
      clear_word_q <= clear_word;
    end
  end

  assign clear_data = ram_rd_data[clear_bank_q];

  // Bank RAMs
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic event_read;
    logic event_write;
    logic clear_read;
    logic clear_write;

    assign event_read = read_valid && (read_bank == 1'(bank));
    assign event_write = write_valid && (write_bank == 1'(bank));
    assign clear_read = clear_valid && (clear_bank == 1'(bank));
    assign clear_write = clear_valid_q && (clear_bank_q == 1'(bank));

    assign ram_rd_en[bank] = event_read || clear_read;
    assign ram_rd_addr[bank] = event_read ? read_word : clear_word;

    assign ram_wr_en[bank] = event_write || clear_write || init_valid;
    assign ram_wr_data[bank] = event_write ? write_data : '0;

    always_comb begin
      if (event_write) begin
        ram_wr_addr[bank] = write_word;
      end else if (clear_write) begin
        ram_wr_addr[bank] = clear_word_q;
      end else begin
        ram_wr_addr[bank] = init_word;
      end
    end

    kl_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en[bank]),
        .rd_addr(ram_rd_addr[bank]),
        .rd_data(ram_rd_data[bank]),
        .wr_en  (ram_wr_en[bank]),
        .wr_addr(ram_wr_addr[bank]),
        .wr_data(ram_wr_data[bank])
    );
  end
endmodule
