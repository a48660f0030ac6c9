// Path state of the pinned connection of every cache entry. An entry is stranded while the path
// its connection sends on in the grouping in use is down. When that changes, or a stranded
// connection is filled, the entry asks for a hold pass, which blocks or unblocks it at qh_sq.
module qh_rel_paths
  import qh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [N_PATHS-1:0] path_up,
    input logic [        1:0] path_width_log2,

    // Context fields of a fill, in its pick cycle
    input logic                 fill_valid,
    input logic [CTX_IDX_W-1:0] fill_idx,
    input logic                 fill_sprayed,
    input logic [   PATH_W-1:0] fill_path,

    // Hold passes
    output logic                 want_found,
    output logic [CTX_IDX_W-1:0] want_idx,
    input  logic                 taken,
    input  logic [CTX_IDX_W-1:0] taken_idx,

    // Stranded state of the entry in the read stage, registered for the decide stage
    input  logic [CTX_IDX_W-1:0] read_idx,
    output logic                 decide_stranded
);

  logic [CTX_ENTRIES-1:0] pinned;
  logic [CTX_ENTRIES-1:0][PATH_W-1:0] path;
  logic [N_PATHS-1:0] down;
  logic [CTX_ENTRIES-1:0] stranded;
  logic [CTX_ENTRIES-1:0] stranded_q;
  logic [CTX_ENTRIES-1:0] want;

  // Down state by pinned path number
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        down[p] <= !path_up[pinned_path(PATH_W'(p), path_width_log2)];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CTX_ENTRIES; i++) stranded[i] = pinned[i] && down[path[i]];
  end

  // Fields of each entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned <= '0;
      path   <= '0;
    end else if (fill_valid) begin
      pinned[fill_idx] <= !fill_sprayed;
      path[fill_idx]   <= fill_path;
    end
  end

  // A change and a fill win over the clear of the pass taken in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stranded_q <= '0;
      want <= '0;
    end else begin
      stranded_q <= stranded;
      for (int i = 0; i < CTX_ENTRIES; i++) begin
        if (taken && (taken_idx == CTX_IDX_W'(i))) want[i] <= 1'b0;
        if (stranded[i] != stranded_q[i]) want[i] <= 1'b1;
      end
      if (fill_valid && !fill_sprayed && down[fill_path]) want[fill_idx] <= 1'b1;
    end
  end

  qh_rel_lowest u_want_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (want),
      .found(want_found),
      .idx  (want_idx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_stranded <= 1'b0;
    end else begin
      decide_stranded <= stranded[read_idx];
    end
  end

endmodule
