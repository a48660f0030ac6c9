// Free list of AXI IDs, one allocation and one return per cycle
module qh_id_pool #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned IW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          take,
    output logic          available,
    output logic [IW-1:0] take_id,
    input  logic          give,
    input  logic [IW-1:0] give_id,
    output logic [CW-1:0] free_count
);

  logic [IW-1:0] ids  [DEPTH];
  logic [IW-1:0] head;
  logic [IW-1:0] tail;

  assign available = (free_count != '0);
  assign take_id   = ids[head];

  // The list starts full, holding every ID once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DEPTH; i++) ids[i] <= IW'(i);
      head <= '0;
      tail <= '0;
      free_count <= CW'(DEPTH);
    end else begin
      if (give) ids[tail] <= give_id;
      if (give) tail <= tail + 1'b1;
      if (take) head <= head + 1'b1;
      free_count <= free_count + CW'(give) - CW'(take);
    end
  end

endmodule
