// One-read one-write RAM with byte write enables. Read data follows rd_en by one cycle; a read of
// the address being written returns the old word. Arrays over 4,096 bits map to
// fakeregfile_128x64 tiles when QH_FAKERAM is defined, with the byte enables spread over the bit
// mask of each tile.
module qh_ram_1r1w_be #(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned BW = WIDTH / 8
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [   BW-1:0] wr_be,
    input  logic [WIDTH-1:0] wr_data
);

`ifdef QH_FAKERAM
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef QH_FAKERAM
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_D = 128;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned RW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_W-1:0] wr_wide;
    logic [COLS*TILE_W-1:0] bit_mask;
    logic [ROWS-1:0][COLS*TILE_W-1:0] rd_rows;
    logic [RW-1:0] rd_row_q;
    logic [AW+7:0] rd_addr_ext;
    logic [AW+7:0] wr_addr_ext;

    assign wr_wide = (COLS * TILE_W)'(wr_data);
    assign rd_addr_ext = (AW + 8)'(rd_addr);
    assign wr_addr_ext = (AW + 8)'(wr_addr);

    always_comb begin
      bit_mask = '0;
      for (int b = 0; b < BW; b++) bit_mask[b*8+:8] = {8{wr_be[b]}};
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= RW'(rd_addr_ext >> 7);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && (RW'(rd_addr_ext >> 7) == RW'(r))),
            .raddr_in (rd_addr_ext[6:0]),
            .rdata_out(rd_rows[r][c*TILE_W+:TILE_W]),
            .wen_in   (wr_en && (RW'(wr_addr_ext >> 7) == RW'(r))),
            .waddr_in (wr_addr_ext[6:0]),
            .wdata_in (wr_wide[c*TILE_W+:TILE_W]),
            .wmask_in (bit_mask[c*TILE_W+:TILE_W])
        );
      end
    end

    assign rd_data = rd_rows[rd_row_q][WIDTH-1:0];
`endif
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int b = 0; b < BW; b++) begin
          if (wr_be[b]) mem[wr_addr][b*8+:8] <= wr_data[b*8+:8];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end

endmodule
