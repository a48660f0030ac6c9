// One-read one-write RAM built from the ASAP7 register-file macros for synthesis. The word is cut
// into up to three slices (64-bit columns, a middle slice of up to 64 bits and the rest), each on
// its own macro kind, and the cut and kinds are picked at elaboration to give the fewest macro
// bits.
module qh_ram_tiled #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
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

  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;

  // Macro bits of one slice, as laid out by qh_ram_slice
  function automatic int unsigned slice_bits(int unsigned width, int unsigned depth,
                                             int unsigned kind);
    int unsigned tile_w;
    int unsigned tile_d;
    int unsigned pack;
    int unsigned lines;
    if (width == 0) return 0;
    tile_w = (kind == KIND_32X46) ? 46 : 64;
    tile_d = (kind == KIND_128X64) ? 128 : (kind == KIND_64X64) ? 64 : 32;
    pack   = 1;
    while (width <= tile_w && pack * 2 * width <= tile_w) pack = pack * 2;
    lines = (depth + pack - 1) / pack;
    return ((width + tile_w - 1) / tile_w) * ((lines + tile_d - 1) / tile_d) * tile_w * tile_d;
  endfunction

  // Best cut, one field of it: 0 = 64-bit columns, 1 = their kind, 2 = width of the middle slice,
  // 3 = its kind, 4 = kind of the rest. Ties go to the cut found first, with the most 64-bit
  // columns.
  function automatic int unsigned plan(int unsigned width, int unsigned depth, int unsigned field);
    int unsigned best;
    int unsigned cost;
    int unsigned left;
    int unsigned choice[5];
    best = '1;
    for (int unsigned f = 0; f < 5; f++) choice[f] = 0;
    for (int unsigned wide = width / 64 + 1; wide > 0; wide--) begin
      left = width - (wide - 1) * 64;
      for (int unsigned mid = 0; mid <= left && mid <= 64; mid++) begin
        for (int unsigned wide_kind = 0; wide_kind < 2; wide_kind++) begin
          for (int unsigned mid_kind = 0; mid_kind < 3; mid_kind++) begin
            for (int unsigned rest_kind = 0; rest_kind < 3; rest_kind++) begin
              cost = slice_bits((wide - 1) * 64, depth, wide_kind) +
                  slice_bits(mid, depth, mid_kind) + slice_bits(left - mid, depth, rest_kind);
              if (cost < best) begin
                best      = cost;
                choice[0] = wide - 1;
                choice[1] = wide_kind;
                choice[2] = mid;
                choice[3] = mid_kind;
                choice[4] = rest_kind;
              end
            end
          end
        end
      end
    end
    return choice[field];
  endfunction

  localparam int unsigned WIDE_W = 64 * plan(WIDTH, DEPTH, 0);
  localparam int unsigned WIDE_KIND = plan(WIDTH, DEPTH, 1);
  localparam int unsigned MID_W = plan(WIDTH, DEPTH, 2);
  localparam int unsigned MID_KIND = plan(WIDTH, DEPTH, 3);
  localparam int unsigned REST_W = WIDTH - WIDE_W - MID_W;
  localparam int unsigned REST_KIND = plan(WIDTH, DEPTH, 4);

  if (WIDE_W > 0) begin : g_wide
    qh_ram_slice #(
        .WIDTH(WIDE_W),
        .DEPTH(DEPTH),
        .KIND (WIDE_KIND)
    ) u_slice (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[0+:WIDE_W]),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data[0+:WIDE_W]),
        .wr_mask(wr_mask[0+:WIDE_W])
    );
  end

  if (MID_W > 0) begin : g_mid
    qh_ram_slice #(
        .WIDTH(MID_W),
        .DEPTH(DEPTH),
        .KIND (MID_KIND)
    ) u_slice (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[WIDE_W+:MID_W]),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data[WIDE_W+:MID_W]),
        .wr_mask(wr_mask[WIDE_W+:MID_W])
    );
  end

  if (REST_W > 0) begin : g_rest
    qh_ram_slice #(
        .WIDTH(REST_W),
        .DEPTH(DEPTH),
        .KIND (REST_KIND)
    ) u_slice (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[WIDE_W+MID_W+:REST_W]),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data[WIDE_W+MID_W+:REST_W]),
        .wr_mask(wr_mask[WIDE_W+MID_W+:REST_W])
    );
  end

endmodule
