// Entry state, tags, dirty bits and LRU order of the context cache, and the view of one set that
// the decision stage works on: the hit way, the victim and the pin summary of every way.
module qh_ctx_tags
  import qh_pkg::*;
#(
    parameter int unsigned TAG_W = CONN_W - CTX_SET_W,
    parameter int unsigned SHORT_PIN_W = 10,
    parameter int unsigned LONG_PIN_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Set view
    input  logic [   CONN_W-1:0] s1_conn,
    input  logic                 s1_long,
    input  logic [CTX_ENTRIES-1:0][SHORT_PIN_W-1:0] short_pins,
    input  logic [CTX_ENTRIES-1:0][ LONG_PIN_W-1:0] long_pins,
    output logic                 hit_any,
    output logic [CTX_WAY_W-1:0] hit_way,
    output logic                 victim_any,
    output logic [CTX_WAY_W-1:0] victim_way,
    output logic                 victim_dirty,
    output logic [    TAG_W-1:0] victim_tag,
    output logic [ CTX_WAYS-1:0] way_pinned,
    output logic [ CTX_WAYS-1:0] way_long,
    output logic [ CTX_WAYS-1:0] way_full,
    output logic                 long_free,

    // Updates
    input logic                 do_hit,
    input logic                 do_alloc,
    input logic                 inval_drop,
    input logic                 done_valid,
    input logic [CTX_IDX_W-1:0] done_idx,
    input qh_ctx_status_e       done_status,

    qh_ctx_fill_if.ctx fill
);

  localparam int unsigned LRU_W = 6;
  localparam int unsigned DIRTY_PORTS = 4;
  localparam int unsigned LONG_WAYS_W = 3;

  typedef enum logic [1:0] {
    ENTRY_INVALID = 2'd0,
    ENTRY_FILL    = 2'd1,
    ENTRY_VALID   = 2'd2
  } entry_state_e;

  // Exact LRU as a pairwise age matrix: bit pair_bit(i, j) with i < j is set when way i is older
  function automatic int unsigned pair_bit(input int unsigned i, input int unsigned j);
    return (i == 0) ? j - 1 : (i == 1) ? j + 1 : 5;
  endfunction

  function automatic logic way_older(input logic [LRU_W-1:0] lru, input int unsigned i,
                                     input int unsigned j);
    if (i < j) return lru[pair_bit(i, j)];
    return !lru[pair_bit(j, i)];
  endfunction

  function automatic logic [LRU_W-1:0] lru_touch(input logic [LRU_W-1:0] lru,
                                                 input logic [CTX_WAY_W-1:0] way);
    logic [LRU_W-1:0] next;
    next = lru;
    for (int unsigned i = 0; i < CTX_WAYS; i++) begin
      for (int unsigned j = i + 1; j < CTX_WAYS; j++) begin
        if (i == 32'(way)) next[pair_bit(i, j)] = 1'b0;
        if (j == 32'(way)) next[pair_bit(i, j)] = 1'b1;
      end
    end
    return next;
  endfunction

  entry_state_e [CTX_ENTRIES-1:0] entry_state;
  logic [CTX_ENTRIES-1:0][TAG_W-1:0] entry_tag;
  logic [CTX_ENTRIES-1:0] entry_dirty;
  logic [CTX_SETS-1:0][LRU_W-1:0] lru;

  logic [CTX_SET_W-1:0] s1_set;
  logic [TAG_W-1:0] s1_conn_tag;
  logic [LRU_W-1:0] set_lru;
  entry_state_e [CTX_WAYS-1:0] set_state;
  logic [CTX_WAYS-1:0][TAG_W-1:0] set_tag;
  logic [CTX_WAYS-1:0] set_dirty;
  logic [CTX_WAYS-1:0] way_hit;
  logic [CTX_WAYS-1:0] way_candidate;
  logic [CTX_WAYS-1:0] way_empty;
  logic [LONG_WAYS_W-1:0] long_ways;
  logic victim_oldest;

  assign s1_set = s1_conn[CTX_SET_W-1:0];
  assign s1_conn_tag = s1_conn[CONN_W-1:CTX_SET_W];
  assign set_lru = lru[s1_set];

  // Ways of the set
  always_comb begin
    logic [CTX_IDX_W-1:0] index;
    long_ways = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      index = {s1_set, CTX_WAY_W'(w)};
      set_state[w] = entry_state[index];
      set_tag[w] = entry_tag[index];
      set_dirty[w] = entry_dirty[index];
      way_hit[w] = (set_state[w] == ENTRY_VALID) && (set_tag[w] == s1_conn_tag);
      way_long[w] = (long_pins[index] != '0);
      way_pinned[w] = way_long[w] || (short_pins[index] != '0);
      way_full[w] = s1_long ? long_pins[index][LONG_PIN_W-1] : short_pins[index][SHORT_PIN_W-1];
      way_candidate[w] = !way_pinned[w] && (set_state[w] != ENTRY_FILL);
      way_empty[w] = way_candidate[w] && (set_state[w] == ENTRY_INVALID);
      long_ways = long_ways + LONG_WAYS_W'(way_long[w]);
    end
  end

  assign long_free = (long_ways < LONG_WAYS_W'(CTX_LONG_PIN_WAYS));

  always_comb begin
    hit_any = 1'b0;
    hit_way = '0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      if (way_hit[w]) begin
        hit_any = 1'b1;
        hit_way = CTX_WAY_W'(w);
      end
    end
  end

  // Victim: the first empty way, else the least recently used unpinned way
  always_comb begin
    victim_any = 1'b0;
    victim_way = '0;
    victim_oldest = 1'b0;
    for (int w = 0; w < CTX_WAYS; w++) begin
      victim_oldest = way_candidate[w];
      for (int v = 0; v < CTX_WAYS; v++) begin
        if (v != w && way_candidate[v] && !way_older(set_lru, w, v)) victim_oldest = 1'b0;
      end
      if (victim_oldest) begin
        victim_any = 1'b1;
        victim_way = CTX_WAY_W'(w);
      end
    end
    for (int w = CTX_WAYS - 1; w >= 0; w--) begin
      if (way_empty[w]) victim_way = CTX_WAY_W'(w);
    end
  end

  assign victim_dirty = (set_state[victim_way] == ENTRY_VALID) && set_dirty[victim_way];
  assign victim_tag = set_tag[victim_way];

  // Dirty marks are taken one cycle late like the pin releases, so a mark sent no later than its
  // owner's release is always seen before the entry can be chosen as a victim.
  logic [DIRTY_PORTS-1:0] dirty_q_valid;
  logic [DIRTY_PORTS-1:0][CTX_IDX_W-1:0] dirty_q_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q_valid <= '0;
      dirty_q_idx   <= '0;
    end else begin
      dirty_q_valid <= {fill.rsp_dirty, fill.rcv_dirty, fill.snd_dirty, fill.sq_dirty};
      dirty_q_idx <= {
        fill.rsp_dirty_idx, fill.rcv_dirty_idx, fill.snd_dirty_idx, fill.sq_dirty_idx
      };
    end
  end

  // State updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_state <= {CTX_ENTRIES{ENTRY_INVALID}};
      entry_dirty <= '0;
      lru <= '0;
    end else begin
      for (int p = 0; p < DIRTY_PORTS; p++) begin
        if (dirty_q_valid[p]) entry_dirty[dirty_q_idx[p]] <= 1'b1;
      end

      if (do_alloc) entry_state[{s1_set, victim_way}] <= ENTRY_FILL;

      if (inval_drop) begin
        entry_state[{s1_set, hit_way}] <= ENTRY_INVALID;
        entry_dirty[{s1_set, hit_way}] <= 1'b0;
      end

      if (done_valid) begin
        entry_state[done_idx] <= (done_status == CTX_HIT) ? ENTRY_VALID : ENTRY_INVALID;
        entry_dirty[done_idx] <= 1'b0;
      end

      if (do_hit) lru[s1_set] <= lru_touch(set_lru, hit_way);
      else if (do_alloc) lru[s1_set] <= lru_touch(set_lru, victim_way);
    end
  end

  // Tags are qualified by entry_state
  always_ff @(posedge clk) begin
    if (do_alloc) entry_tag[{s1_set, victim_way}] <= s1_conn_tag;
  end

endmodule
