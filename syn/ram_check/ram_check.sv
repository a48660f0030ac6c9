// Every RAM shape of the design, and a few odd ones, mapped to macros and checked against arrays
module ram_check;

  localparam int SHAPES = 21;
  localparam int unsigned SHAPE_W[SHAPES] = '{
      192,
      128,
      96,
      49,
      378,
      256,
      112,
      512,
      512,
      26,
      11,
      64,
      158,
      132,
      192,
      512,
      3,
      20,
      100,
      24,
      47
  };
  localparam int unsigned SHAPE_D[SHAPES] = '{
      256,
      128,
      256,
      2048,
      256,
      32,
      256,
      256,
      32,
      1024,
      4096,
      1024,
      64,
      256,
      256,
      288,
      2048,
      1000,
      100,
      300,
      77
  };
  localparam bit SHAPE_BYTES[SHAPES] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      0,
      0,
      0,
      1,
      0
  };

  logic clk = 1'b0;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];

  always #1 clk = ~clk;

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    ram_check_shape #(
        .WIDTH(SHAPE_W[s]),
        .DEPTH(SHAPE_D[s]),
        .BYTES(SHAPE_BYTES[s])
    ) u_shape (
        .clk   (clk),
        .done  (done[s]),
        .errors(errors[s])
    );
  end

  always @(posedge clk) begin
    if (&done) begin
      automatic int total = 0;
      for (int s = 0; s < SHAPES; s++) total += errors[s];
      if (total == 0) $display("PASS");
      else $display("FAIL %0d errors", total);
      $finish;
    end
  end

endmodule
