// One-read one-write RAM wrapper, flops up to 4,096 bits and register-file macros above
module kl_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 48
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_BITS_MAX = 4096;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
`ifdef SYNTHESIS
        rd_data_q <= mem[rd_addr];
`else
        // Give X on a same-word read and write, as the macros do, so that a missing forward
        // shows. The X is taken at the read itself, so a random start cannot fake a collision.
        rd_data_q <= (wr_en && (wr_addr == rd_addr)) ? 'x : mem[rd_addr];
`endif
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macro
    localparam int TILE_DEPTH = 128;
    localparam int TILE_WIDTH = 64;
    localparam int TILE_ADDR_W = 7;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] wr_mask;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_data;

    // Address split
    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign rd_tile_addr = rd_addr[TILE_ADDR_W-1:0];
      assign wr_tile_addr = wr_addr[TILE_ADDR_W-1:0];
      assign rd_row = ROW_W'(rd_addr[ADDR_W-1:TILE_ADDR_W]);
      assign wr_row = ROW_W'(wr_addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign rd_tile_addr = TILE_ADDR_W'(rd_addr);
      assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Padding columns are masked off
    assign wr_data_pad = PAD_WIDTH'(wr_data);
    assign wr_mask = PAD_WIDTH'({WIDTH{1'b1}});

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (rd_tile_addr),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wr_mask[column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Output row select
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = row_data[rd_row_q][WIDTH-1:0];
    end else begin : g_row_single
      assign rd_data = row_data[0][WIDTH-1:0];
    end
  end
endmodule
