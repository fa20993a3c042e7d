// One-port RAM wrapper, flops up to 4,096 bits, the 128 x 64 macro at its own size and 2048 x 39
// macro tiles for every other size above
module kl_ram_1rw #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_BITS_MAX = 4096;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata_q <= mem[addr];
        end
      end
    end

`ifdef SYNTHESIS
    assign rdata = rdata_q;
`else
    // Give X after a write, as the macro does
    logic written_q;

    always_ff @(posedge clk) begin
      if (en) begin
        written_q <= we;
      end
    end

    assign rdata = written_q ? 'x : rdata_q;
`endif

  end else if (DEPTH == 128 && WIDTH == 64) begin : g_macro_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else begin : g_macro
    localparam int TILE_DEPTH = 2048;
    localparam int TILE_WIDTH = 39;
    localparam int TILE_ADDR_W = 11;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_data;

    // Address split
    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row_sel   = ROW_W'(addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row_sel   = '0;
    end

    // The macro has no mask, so padding columns are written with zero
    assign wdata_pad = PAD_WIDTH'(wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && (row_sel == ROW_W'(row))),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Output row select
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] row_sel_q;

      always_ff @(posedge clk) begin
        if (en) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata = row_data[row_sel_q][WIDTH-1:0];
    end else begin : g_row_single
      assign rdata = row_data[0][WIDTH-1:0];
    end
  end
endmodule
