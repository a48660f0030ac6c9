// Lowest set bit of a cache-entry vector, found by a tree of pairs and registered
module qh_rel_lowest
  import qh_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [CTX_ENTRIES-1:0] bits,
    output logic                   found,
    output logic [  CTX_IDX_W-1:0] idx
);

  localparam int unsigned LEVELS = CTX_IDX_W;

  logic [LEVELS:0][CTX_ENTRIES-1:0] tree_valid;
  logic [LEVELS:0][CTX_ENTRIES-1:0][CTX_IDX_W-1:0] tree_idx;

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        if (level == 0) begin
          tree_valid[level][i] = bits[i];
          tree_idx[level][i]   = CTX_IDX_W'(i);
        end else if (i < (CTX_ENTRIES >> level)) begin
          tree_valid[level][i] = tree_valid[level-1][2*i] || tree_valid[level-1][2*i+1];
          tree_idx[level][i] = tree_valid[level-1][2*i] ?
              tree_idx[level-1][2*i] : tree_idx[level-1][2*i+1];
        end else begin
          tree_valid[level][i] = 1'b0;
          tree_idx[level][i]   = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found <= 1'b0;
    end else begin
      found <= tree_valid[LEVELS][0];
    end
  end

  always_ff @(posedge clk) begin
    idx <= tree_idx[LEVELS][0];
  end

endmodule
