// Table walks of the translation pipeline. A request that misses the region cache or the TLB
// starts a walk (or joins one already fetching its line), and each walk reads one 64-byte beat of
// the region table or of a page list. The beat stays in the walk, so the parked requests replay
// from it, until no request refers to the walk any more.
module qh_tpt_walk
  import qh_pkg::*;
  import qh_tpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // New walk from the last pipeline stage
    input logic                          alloc,
    input logic       [      WALK_W-1:0] alloc_walk,
    input walk_kind_e                    alloc_kind,
    input logic       [REGION_IDX_W-1:0] alloc_index,
    input logic       [      LINE_W-1:0] alloc_line,
    input logic       [      AXI_AW-1:0] alloc_addr,
    input logic                          alloc_half,

    // Walks that a request still refers to
    input logic [WALKS-1:0] walk_ref,

    qh_axi_rd_if.client rd,

    output walk_state_e                    walk_state  [WALKS],
    output walk_kind_e                     walk_kind   [WALKS],
    output logic        [REGION_IDX_W-1:0] walk_index  [WALKS],
    output logic        [      LINE_W-1:0] walk_line   [WALKS],
    output logic                           walk_half   [WALKS],
    output logic                           walk_stale  [WALKS],
    output logic                           walk_err    [WALKS],
    output logic        [      AXI_DW-1:0] walk_beat   [WALKS],
    output logic        [       WALKS-1:0] walk_waiting,

    // Beat taken the cycle before, for the cache fills
    output logic              fill_valid,
    output logic [WALK_W-1:0] fill_walk
);

  logic [AXI_AW-1:0] walk_addr[WALKS];
  logic ar_valid_q;
  logic [WALK_W-1:0] ar_walk_q;
  logic [AXI_AW-1:0] ar_addr_q;
  logic ar_load;
  logic [WALK_W-1:0] ar_pick;

  // Issue pick
  always_comb begin
    ar_pick = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      if (walk_state[w] == W_ISSUE) ar_pick = WALK_W'(w);
    end
  end

  assign ar_load = (!ar_valid_q || rd.ar_ready) && walk_state[ar_pick] == W_ISSUE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WALKS; w++) walk_state[w] <= W_IDLE;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if (walk_state[w] == W_DONE && !walk_ref[w]) walk_state[w] <= W_IDLE;
      end
      if (alloc) walk_state[alloc_walk] <= W_ISSUE;
      if (ar_load) walk_state[ar_pick] <= W_WAIT;
      if (rd.r_valid) walk_state[rd.r_tag[WALK_W-1:0]] <= W_DONE;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WALKS; w++) begin
      if (flush) walk_stale[w] <= 1'b1;
    end
    if (alloc) begin
      walk_kind[alloc_walk]  <= alloc_kind;
      walk_index[alloc_walk] <= alloc_index;
      walk_line[alloc_walk]  <= alloc_line;
      walk_addr[alloc_walk]  <= alloc_addr;
      walk_half[alloc_walk]  <= alloc_half;
      walk_stale[alloc_walk] <= flush;
    end
    if (rd.r_valid) begin
      walk_beat[rd.r_tag[WALK_W-1:0]] <= rd.r_data;
      walk_err[rd.r_tag[WALK_W-1:0]]  <= rd.r_resp != AXI_OKAY;
    end
  end

  always_comb begin
    for (int w = 0; w < WALKS; w++) walk_waiting[w] = walk_state[w] == W_WAIT;
  end

  // Table reads, one beat each
  always_ff @(posedge clk) begin
    if (!rst_n) ar_valid_q <= 1'b0;
    else if (ar_load) ar_valid_q <= 1'b1;
    else if (rd.ar_ready) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_walk_q <= ar_pick;
      ar_addr_q <= walk_addr[ar_pick];
    end
  end

  assign rd.ar_valid = ar_valid_q && rst_n;
  assign rd.ar_addr  = ar_addr_q;
  assign rd.ar_len   = '0;
  assign rd.ar_tag   = CLIENT_TAG_W'(ar_walk_q);

  // Cache fills, the cycle after the beat
  always_ff @(posedge clk) begin
    if (!rst_n) fill_valid <= 1'b0;
    else fill_valid <= rd.r_valid;
  end

  always_ff @(posedge clk) begin
    if (rd.r_valid) fill_walk <= rd.r_tag[WALK_W-1:0];
  end

endmodule
