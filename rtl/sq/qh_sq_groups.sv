// Send-queue group of every cache entry. The 16-bit indices sit in RAMs, one copy per reader (group
// stage, emission and gather), and the state and skip flag, which every reader needs in the cycle
// it asks, sit in flops. Each reader reads its copy in the cycle it loads an entry, and a forward
// register holds whatever is written to that entry from the load on. The group stage reads in its
// pick stage a cycle ahead and gets the word through a register. At most one RAM write happens per
// cycle, written to both macro copies a cycle later: the caller holds group writes and emission
// writes while a fill is written, and never lets a group write and an emission write meet.
module qh_sq_groups
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fill from the context cache. The reserved bits are not kept and are written back as zero.
    input logic                       fill_valid,
    input logic       [CTX_IDX_W-1:0] fill_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input qh_ctx_sq_t                 fill_sq,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pick and group stages: read entry, its group, and the stage's write
    input  logic                       pick_read,
    input  logic       [CTX_IDX_W-1:0] pick_read_idx,
    input  logic                       pick_advance,
    input  logic       [CTX_IDX_W-1:0] pick_idx,
    input  logic       [CTX_IDX_W-1:0] stage_idx,
    output qh_ctx_sq_t                 stage_sq,
    input  logic                       group_write,
    // The group stage never changes the skip index
    /* verilator lint_off UNUSEDSIGNAL */
    input  qh_ctx_sq_t                 group_sq,
    /* verilator lint_on UNUSEDSIGNAL */

    // Emission: loaded entry, its skip, and the skip updates
    input  logic                 emit_load,
    input  logic [CTX_IDX_W-1:0] emit_load_idx,
    input  logic [CTX_IDX_W-1:0] emit_idx,
    output logic                 emit_skip_valid,
    output logic [WQE_IDX_W-1:0] emit_skip_index,
    input  logic                 skip_set,
    input  logic                 skip_clear,
    input  logic [WQE_IDX_W-1:0] skip_index,
    input  logic                 fetch_rewind,
    input  logic [CTX_IDX_W-1:0] rewind_idx,
    input  logic [WQE_IDX_W-1:0] rewind_index,

    // Writeback
    input  logic                       gather_valid,
    input  logic       [CTX_IDX_W-1:0] gather_idx,
    output qh_ctx_sq_t                 gather_sq,
    output logic                       gather_pend,
    output logic                       dirty,
    output logic       [CTX_IDX_W-1:0] dirty_idx
);

  localparam int unsigned INDEX_BYTES = WQE_IDX_W / 8;
  localparam int unsigned WORD_W = 3 * WQE_IDX_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;

  typedef struct packed {
    logic [WQE_IDX_W-1:0] skip_index;
    logic [WQE_IDX_W-1:0] sq_fetch;
    logic [WQE_IDX_W-1:0] sq_pi;
  } index_word_t;

  localparam logic [WORD_BYTES-1:0] BE_PI = {{(2 * INDEX_BYTES) {1'b0}}, {INDEX_BYTES{1'b1}}};
  localparam logic [WORD_BYTES-1:0] BE_FETCH = BE_PI << INDEX_BYTES;
  localparam logic [WORD_BYTES-1:0] BE_SKIP = BE_PI << (2 * INDEX_BYTES);

  // Flags in flops
  qh_sq_state_e [CTX_ENTRIES-1:0] state;
  logic [CTX_ENTRIES-1:0] skip_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_valid <= '0;
      for (int e = 0; e < CTX_ENTRIES; e++) state[e] <= SQ_IDLE;
    end else begin
      if (fill_valid) begin
        state[fill_idx] <= fill_sq.state;
        skip_valid[fill_idx] <= fill_sq.skip_valid;
      end
      if (group_write) begin
        state[stage_idx] <= group_sq.state;
        skip_valid[stage_idx] <= group_sq.skip_valid;
      end
      if (skip_set) skip_valid[emit_idx] <= 1'b1;
      if (skip_clear) skip_valid[emit_idx] <= 1'b0;
    end
  end

  // The one index write of the cycle
  logic wr_en;
  logic [CTX_IDX_W-1:0] wr_idx;
  logic [WORD_BYTES-1:0] wr_be;
  index_word_t wr_word;

  always_comb begin
    wr_en   = 1'b1;
    wr_idx  = fill_idx;
    wr_be   = '1;
    wr_word = '{skip_index: fill_sq.skip_index, sq_fetch: fill_sq.sq_fetch, sq_pi: fill_sq.sq_pi};
    if (fill_valid) begin
      wr_en = 1'b1;
    end else if (group_write) begin
      wr_idx  = stage_idx;
      wr_be   = BE_PI | BE_FETCH;
      wr_word = '{skip_index: '0, sq_fetch: group_sq.sq_fetch, sq_pi: group_sq.sq_pi};
    end else if (skip_set) begin
      wr_idx  = emit_idx;
      wr_be   = BE_SKIP;
      wr_word = '{skip_index: skip_index, sq_fetch: '0, sq_pi: '0};
    end else if (fetch_rewind) begin
      wr_idx  = rewind_idx;
      wr_be   = BE_FETCH;
      wr_word = '{skip_index: '0, sq_fetch: rewind_index, sq_pi: '0};
    end else begin
      wr_en = 1'b0;
    end
  end

  // The index RAMs are written a cycle late from flops, so the decision feeds no macro pin
  logic ram_wr_en;
  logic [CTX_IDX_W-1:0] ram_wr_idx;
  logic [WORD_BYTES-1:0] ram_wr_be;
  index_word_t ram_wr_word;

  always_ff @(posedge clk) begin
    if (!rst_n) ram_wr_en <= 1'b0;
    else ram_wr_en <= wr_en;
  end

  always_ff @(posedge clk) begin
    ram_wr_idx  <= wr_idx;
    ram_wr_be   <= wr_be;
    ram_wr_word <= wr_word;
  end

  // Group stage copy
  index_word_t stage_ram;
  index_word_t pick_fwd;
  logic [WORD_BYTES-1:0] pick_fwd_be;
  index_word_t pick_word;
  index_word_t stage_word;

  qh_ram_1r1w_be #(
      .WIDTH(WORD_W),
      .DEPTH(CTX_ENTRIES)
  ) u_stage_ram (
      .clk    (clk),
      .rd_en  (pick_read),
      .rd_addr(pick_read_idx),
      .rd_data(stage_ram),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_idx),
      .wr_be  (ram_wr_be),
      .wr_data(ram_wr_word)
  );

  // A read misses both the write of its own cycle and the late RAM write of the one before
  logic late_hit;
  logic [WORD_BYTES-1:0] late_be;
  logic pick_read_q;

  assign late_hit = ram_wr_en && (ram_wr_idx == pick_read_idx);
  assign late_be  = late_hit ? ram_wr_be : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) pick_read_q <= 1'b0;
    else pick_read_q <= pick_read;
  end

  // The RAM word is valid only in the cycle after the read, while the pick stage can wait longer
  // for the group stage. The forward register takes the whole word in that cycle and serves the
  // pick stage from then on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_fwd_be <= '0;
    end else if (pick_read) begin
      pick_fwd_be <= late_be | ((wr_en && (wr_idx == pick_read_idx)) ? wr_be : '0);
    end else if (pick_read_q) begin
      pick_fwd_be <= '1;
    end else if (wr_en && (wr_idx == pick_idx)) begin
      pick_fwd_be <= pick_fwd_be | wr_be;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (wr_en && wr_be[b] && (wr_idx == (pick_read ? pick_read_idx : pick_idx))) begin
        pick_fwd[b*8+:8] <= wr_word[b*8+:8];
      end else if (pick_read && late_be[b]) begin
        pick_fwd[b*8+:8] <= ram_wr_word[b*8+:8];
      end else if (!pick_read && pick_read_q) begin
        pick_fwd[b*8+:8] <= pick_word[b*8+:8];
      end
    end
  end

  // The RAM word is registered on its way into the group stage, so the stage decides from flops.
  // The write of the cycle it moves in is merged there, and later writes go straight in.
  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      pick_word[b*8+:8] = pick_fwd_be[b] ? pick_fwd[b*8+:8] : stage_ram[b*8+:8];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (pick_advance) begin
        if (wr_en && wr_be[b] && (wr_idx == pick_idx)) stage_word[b*8+:8] <= wr_word[b*8+:8];
        else stage_word[b*8+:8] <= pick_word[b*8+:8];
      end else if (wr_en && wr_be[b] && (wr_idx == stage_idx)) begin
        stage_word[b*8+:8] <= wr_word[b*8+:8];
      end
    end
  end

  always_comb begin
    stage_sq = '0;
    stage_sq.sq_pi = stage_word.sq_pi;
    stage_sq.sq_fetch = stage_word.sq_fetch;
    stage_sq.skip_index = stage_word.skip_index;
    stage_sq.state = state[stage_idx];
    stage_sq.skip_valid = skip_valid[stage_idx];
  end

  // Emission copy, skip index only
  logic [WQE_IDX_W-1:0] emit_ram;
  logic [WQE_IDX_W-1:0] emit_fwd;
  logic emit_fwd_valid;
  logic skip_wr_en;
  logic [CTX_IDX_W-1:0] skip_wr_idx;
  logic [WQE_IDX_W-1:0] skip_wr_data;

  assign skip_wr_en   = wr_en && wr_be[2*INDEX_BYTES];
  assign skip_wr_idx  = wr_idx;
  assign skip_wr_data = wr_word.skip_index;

  qh_ram_1r1w #(
      .WIDTH(WQE_IDX_W),
      .DEPTH(CTX_ENTRIES)
  ) u_emit_ram (
      .clk    (clk),
      .rd_en  (emit_load),
      .rd_addr(emit_load_idx),
      .rd_data(emit_ram),
      .wr_en  (skip_wr_en),
      .wr_addr(skip_wr_idx),
      .wr_data(skip_wr_data)
  );

  // Emission can be held past the cycle after the load, so the forward register takes the RAM
  // word in that cycle and serves emission from then on
  logic emit_load_q;

  always_ff @(posedge clk) begin
    if (!rst_n) emit_load_q <= 1'b0;
    else emit_load_q <= emit_load;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_fwd_valid <= 1'b0;
    end else if (emit_load) begin
      emit_fwd_valid <= skip_wr_en && (skip_wr_idx == emit_load_idx);
    end else if (emit_load_q || (skip_wr_en && (skip_wr_idx == emit_idx))) begin
      emit_fwd_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (skip_wr_en && (skip_wr_idx == (emit_load ? emit_load_idx : emit_idx))) begin
      emit_fwd <= skip_wr_data;
    end else if (!emit_load && emit_load_q) begin
      emit_fwd <= emit_skip_index;
    end
  end

  assign emit_skip_valid = skip_valid[emit_idx];
  assign emit_skip_index = emit_fwd_valid ? emit_fwd : emit_ram;

  // Gather copy
  index_word_t gather_ram;
  qh_sq_state_e gather_state;
  logic gather_skip_valid;
  qh_ctx_sq_t gather_pipe[CTX_GATHER_LAT];
  logic [CTX_GATHER_LAT-1:0] pend_pipe;
  logic gather_read;

  qh_ram_1r1w_be #(
      .WIDTH(WORD_W),
      .DEPTH(CTX_ENTRIES)
  ) u_gather_ram (
      .clk    (clk),
      .rd_en  (gather_valid),
      .rd_addr(gather_idx),
      .rd_data(gather_ram),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_idx),
      .wr_be  (ram_wr_be),
      .wr_data(ram_wr_word)
  );

  always_ff @(posedge clk) begin
    if (gather_valid) begin
      gather_state <= state[gather_idx];
      gather_skip_valid <= skip_valid[gather_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) gather_read <= 1'b0;
    else gather_read <= gather_valid;
  end

  // A victim that is idle with WQEs left to fetch can only be a connection held at qh_rel, whose
  // unblock would name an entry that is gone. It is written back pending, and qh_sq sets its
  // pending bit, so its promotion reads it again.
  assign pend_pipe[0] = gather_read && (gather_state == SQ_IDLE) &&
      (gather_ram.sq_pi != gather_ram.sq_fetch);

  always_comb begin
    gather_pipe[0] = '0;
    gather_pipe[0].sq_pi = gather_ram.sq_pi;
    gather_pipe[0].sq_fetch = gather_ram.sq_fetch;
    gather_pipe[0].skip_index = gather_ram.skip_index;
    gather_pipe[0].state = pend_pipe[0] ? SQ_PENDING : gather_state;
    gather_pipe[0].skip_valid = gather_skip_valid;
  end

  for (genvar i = 1; i < CTX_GATHER_LAT; i++) begin : g_gather
    always_ff @(posedge clk) gather_pipe[i] <= gather_pipe[i-1];
    always_ff @(posedge clk) begin
      if (!rst_n) pend_pipe[i] <= 1'b0;
      else pend_pipe[i] <= pend_pipe[i-1];
    end
  end

  assign gather_sq   = gather_pipe[CTX_GATHER_LAT-1];
  assign gather_pend = pend_pipe[CTX_GATHER_LAT-1];

  // Dirty marks follow the write by one cycle. The gather RAM has the new value a cycle later, which
  // is still well before the pin release lets the context cache gather the entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty <= 1'b0;
      dirty_idx <= '0;
    end else begin
      dirty <= group_write || skip_set || skip_clear || fetch_rewind;
      dirty_idx <= group_write ? stage_idx : fetch_rewind ? rewind_idx : emit_idx;
    end
  end

endmodule
