// Checker bound into every qh_fifo
module qh_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [   CW-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CW'(DEPTH)) |-> !in_ready);

endmodule

bind qh_fifo qh_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
