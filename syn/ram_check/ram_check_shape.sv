// Random reads and writes on one wrapper shape against a plain array. In a cycle without a read
// the output must be the macro garbage of the last read word, so that a wrapper that holds data
// fails.
module ram_check_shape #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter bit BYTES = 1'b0,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned BW = (WIDTH + 7) / 8,
    localparam int unsigned WORDS = (WIDTH + 31) / 32
) (
    input  logic clk,
    output logic done = 1'b0,
    output int   errors
);

  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [   BW-1:0] wr_be;
  logic [WIDTH-1:0] expect_mem     [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic             check_q = 1'b0;
  int               cycle = 0;
  int               reads = 0;
  int               mismatches = 0;

  // The macros see each write a cycle late, and their garbage is the inverse of the word they
  // read. A read of a line with a write still on its way gets the new bits from the bypass, but
  // the garbage after it comes from the macro alone.
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
  logic [WIDTH-1:0] macro_mem           [DEPTH];
  logic             late_wr_en = 1'b0;
  logic [   AW-1:0] late_wr_addr;
  logic [WIDTH-1:0] late_wr_data;
  logic [   BW-1:0] late_wr_be;
  logic [WIDTH-1:0] garbage;
  logic             read_seen = 1'b0;
  int               idle_checks = 0;
  int               idle_mismatches = 0;

  assign errors = mismatches + idle_mismatches;

  if (BYTES) begin : g_be
    qh_ram_1r1w_be #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_be  (wr_be),
        .wr_data(wr_data)
    );
  end else begin : g_plain
    qh_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int w = 0; w < WORDS; w++) word[w*32+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  // Writes cover every address first, then reads and writes go to random addresses, often the
  // same one in the same cycle
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    rd_en <= (cycle >= int'(DEPTH)) && ($urandom_range(0, 3) != 0);
    rd_addr <= AW'($urandom_range(0, DEPTH - 1));
    wr_en <= (cycle < int'(DEPTH)) || ($urandom_range(0, 1) != 0);
    wr_addr <= (cycle < int'(DEPTH)) ? AW'(cycle) : ($urandom_range(
        0, 3
    ) == 0) ? AW'($urandom_range(
        0, DEPTH - 1
    )) : rd_addr;
    wr_data <= random_word();
    wr_be <= (BYTES && cycle >= int'(DEPTH)) ? BW'({$urandom(), $urandom()}) : '1;
    if (cycle == int'(CYCLES)) done <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wr_be[b/8]) expect_mem[wr_addr][b] <= wr_data[b];
      end
    end
    check_q <= rd_en;
    if (rd_en) expect_data <= expect_mem[rd_addr];
    if (check_q && !done) begin
      reads <= reads + 1;
      if (rd_data !== expect_data) begin
        mismatches <= mismatches + 1;
        if (mismatches < 4)
          $display("%0d x %0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expect_data);
      end
    end
  end

  // Cycles without a read
  always_ff @(posedge clk) begin
    late_wr_en   <= wr_en;
    late_wr_addr <= wr_addr;
    late_wr_data <= wr_data;
    late_wr_be   <= wr_be;
    if (late_wr_en) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (late_wr_be[b/8]) macro_mem[late_wr_addr][b] <= late_wr_data[b];
      end
    end
    if (rd_en) garbage <= ~(USE_MACRO ? macro_mem[rd_addr] : expect_mem[rd_addr]);
    if (check_q) read_seen <= 1'b1;
    if (read_seen && !check_q && !done) begin
      idle_checks <= idle_checks + 1;
      if (rd_data !== garbage) begin
        idle_mismatches <= idle_mismatches + 1;
        if (idle_mismatches < 4)
          $display(
              "%0d x %0d: %h after a cycle without a read, expected the garbage %h",
              DEPTH,
              WIDTH,
              rd_data,
              garbage
          );
      end
    end
  end

  final
    $display(
        "%0d x %0d%s: %0d reads, %0d errors, %0d cycles without a read, %0d errors",
        DEPTH,
        WIDTH,
        BYTES ? " bytes" : "",
        reads,
        mismatches,
        idle_checks,
        idle_mismatches
    );

endmodule
