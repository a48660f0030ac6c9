// One-port RAM. rdata is valid in the cycle after a read and undefined after a cycle without one,
// as on the macros. Arrays over 4,096 bits map to fakeram7_256x256 tiles when QH_FAKERAM is
// defined.
module qh_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef QH_FAKERAM
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef QH_FAKERAM
    localparam int unsigned TILE_W = 256;
    localparam int unsigned TILE_D = 256;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned RW = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_W-1:0] wide;
    logic [ROWS-1:0][COLS*TILE_W-1:0] rows;
    logic [RW-1:0] row_q;
    logic [AW+8:0] addr_ext;

    assign wide = (COLS * TILE_W)'(wdata);
    assign addr_ext = (AW + 9)'(addr);

    always_ff @(posedge clk) begin
      if (en && !we) row_q <= RW'(addr_ext >> 8);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (en && (RW'(addr_ext >> 8) == RW'(r))),
            .we_in  (we),
            .addr_in(addr_ext[7:0]),
            .wd_in  (wide[c*TILE_W+:TILE_W]),
            .rd_out (rows[r][c*TILE_W+:TILE_W])
        );
      end
    end

    assign rdata = rows[row_q][WIDTH-1:0];
`endif
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic read_q;

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
    end

    // The word is inverted after the first cycle without a read and stays so until the next
    // read. The macros hold nothing, so a unit that uses the word late must fail here too.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) rdata <= mem[addr];
      else if (read_q) rdata <= ~rdata;
    end
  end

endmodule
