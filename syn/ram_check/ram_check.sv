// Every RAM shape of the elaborated design, and a few odd ones, mapped to macros and checked
// against arrays
module ram_check;

  // Written by shapes.py from the elaborated design
  `include "ram_check_shapes.svh"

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
