// Round-robin pick among requesters, starting after the last one taken
module qh_rx_rr #(
    parameter  int unsigned N = 8,
    localparam int unsigned W = $clog2(N)
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         take,
    output logic         any,
    output logic [W-1:0] grant
);

  logic [W-1:0] last;

  always_comb begin
    any   = |req;
    grant = '0;
    for (int d = N - 1; d >= 0; d--) begin
      logic [W-1:0] k;
      k = last + W'(1) + W'(d);
      if (req[k]) grant = k;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last <= W'(N - 1);
    else if (take) last <= grant;
  end

endmodule
