// Columns of one one-read one-write register-file macro kind for a slice of a RAM wrapper. A word
// narrower than half the macro width is packed several to a macro row (a power of two, so the
// slot is a field of the address), written under the bit mask of its slot and picked out of the
// row on the read side. Deeper words stack macros by row.
//
// Every macro write pin is driven from a flop of its own stack and column, so a write lands in
// the macro a cycle after the caller gives it. A read of the line still waiting in those flops
// takes the waiting bits from a bypass, which keeps the behaviour of a plain array.
module qh_ram_slice #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned KIND = 0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic [WIDTH-1:0] wr_mask
);

  // Macro kinds: 0 is fakeregfile_128x64, 1 is fakeregfile_64x64, 2 is fakeregfile_32x46
  localparam int unsigned TILE_W = (KIND == 2) ? 46 : 64;
  localparam int unsigned TILE_D = (KIND == 0) ? 128 : (KIND == 1) ? 64 : 32;
  localparam int unsigned TILE_AW = $clog2(TILE_D);

  localparam int unsigned PACK_LOG = (WIDTH <= TILE_W) ? $clog2(TILE_W / WIDTH + 1) - 1 : 0;
  localparam int unsigned PACK = 1 << PACK_LOG;
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned LINE_W = COLS * TILE_W;
  localparam int unsigned LINES = (DEPTH + PACK - 1) / PACK;
  localparam int unsigned STACK = (LINES + TILE_D - 1) / TILE_D;
  localparam int unsigned SW = (STACK > 1) ? $clog2(STACK) : 1;
  localparam int unsigned SLOT_W = (PACK > 1) ? PACK_LOG : 1;
  localparam int unsigned XW = AW + TILE_AW + SW + 1;

  logic [XW-1:0] rd_addr_ext;
  logic [XW-1:0] wr_addr_ext;
  logic [XW-1:0] rd_line;
  logic [XW-1:0] wr_line;
  logic [SLOT_W-1:0] rd_slot;
  logic [SLOT_W-1:0] wr_slot;
  logic [SLOT_W-1:0] rd_slot_q;
  logic [SW-1:0] rd_stack_q;
  logic [LINE_W-1:0] line_data;
  logic [LINE_W-1:0] line_mask;
  logic [STACK-1:0][LINE_W-1:0] rd_lines;
  logic [LINE_W-1:0] rd_line_data;
  logic [LINE_W-1:0] rd_macro_data;
  logic wr_pend;
  logic [XW-1:0] wr_pend_line;
  logic [LINE_W-1:0] wr_pend_data;
  logic [LINE_W-1:0] wr_pend_mask;
  logic bypass_q;
  logic [LINE_W-1:0] bypass_data_q;
  logic [LINE_W-1:0] bypass_mask_q;

  // Address split
  assign rd_addr_ext = XW'(rd_addr);
  assign wr_addr_ext = XW'(wr_addr);
  assign rd_line = rd_addr_ext >> PACK_LOG;
  assign wr_line = wr_addr_ext >> PACK_LOG;
  assign rd_slot = (PACK > 1) ? SLOT_W'(rd_addr_ext) : '0;
  assign wr_slot = (PACK > 1) ? SLOT_W'(wr_addr_ext) : '0;

  // Write lanes
  always_comb begin
    line_data = '0;
    line_mask = '0;
    for (int p = 0; p < PACK; p++) begin
      line_data[p*WIDTH+:WIDTH] = wr_data;
      if (SLOT_W'(p) == wr_slot) line_mask[p*WIDTH+:WIDTH] = wr_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot_q  <= rd_slot;
      rd_stack_q <= SW'(rd_line >> TILE_AW);
    end
  end

  // Write waiting a cycle
  always_ff @(posedge clk) begin
    wr_pend <= wr_en;
    if (wr_en) begin
      wr_pend_line <= wr_line;
      wr_pend_data <= line_data;
      wr_pend_mask <= line_mask;
    end
  end

  // Read of the waiting line. The bypass drops after a cycle without a read, so the output is then
  // the macro's own garbage and holds none of the waiting bits.
  always_ff @(posedge clk) begin
    bypass_q <= rd_en && wr_pend && (rd_line == wr_pend_line);
    if (rd_en) begin
      bypass_data_q <= wr_pend_data;
      bypass_mask_q <= wr_pend_mask;
    end
  end

  for (genvar s = 0; s < STACK; s++) begin : g_stack
    logic rd_hit;
    logic wr_hit;

    assign rd_hit = rd_en && ((rd_line >> TILE_AW) == XW'(s));
    assign wr_hit = wr_en && ((wr_line >> TILE_AW) == XW'(s));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic wen_q;
      logic [TILE_AW-1:0] waddr_q;
      logic [TILE_W-1:0] wdata_q;
      logic [TILE_W-1:0] wmask_q;

      always_ff @(posedge clk) begin
        wen_q <= wr_hit;
        if (wr_hit) begin
          waddr_q <= wr_line[TILE_AW-1:0];
          wdata_q <= line_data[c*TILE_W+:TILE_W];
          wmask_q <= line_mask[c*TILE_W+:TILE_W];
        end
      end

      if (KIND == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_hit),
            .raddr_in (rd_line[TILE_AW-1:0]),
            .rdata_out(rd_lines[s][c*TILE_W+:TILE_W]),
            .wen_in   (wen_q),
            .waddr_in (waddr_q),
            .wdata_in (wdata_q),
            .wmask_in (wmask_q)
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_hit),
            .raddr_in (rd_line[TILE_AW-1:0]),
            .rdata_out(rd_lines[s][c*TILE_W+:TILE_W]),
            .wen_in   (wen_q),
            .waddr_in (waddr_q),
            .wdata_in (wdata_q),
            .wmask_in (wmask_q)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_hit),
            .raddr_in (rd_line[TILE_AW-1:0]),
            .rdata_out(rd_lines[s][c*TILE_W+:TILE_W]),
            .wen_in   (wen_q),
            .waddr_in (waddr_q),
            .wdata_in (wdata_q),
            .wmask_in (wmask_q)
        );
      end
    end
  end

  // Read lane
  assign rd_macro_data = rd_lines[rd_stack_q];
  assign rd_line_data = bypass_q ? (rd_macro_data & ~bypass_mask_q) | (bypass_data_q & bypass_mask_q)
                                 : rd_macro_data;
  assign rd_data = rd_line_data[rd_slot_q*WIDTH+:WIDTH];

endmodule
