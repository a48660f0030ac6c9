// Cover point bound into qh_ctx_wb: a victim written back while its window has holes
module qh_cov_ctx_wb
  import qh_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        gathered_valid,
    input qh_ctx_win_t gather_win
);

  c_evict_with_holes :
  cover property (@(posedge clk) disable iff (!rst_n) gathered_valid && (gather_win.received != '0));

endmodule

bind qh_ctx_wb qh_cov_ctx_wb u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .gathered_valid(gathered_valid),
    .gather_win    (gather_win)
);
