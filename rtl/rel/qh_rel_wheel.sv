// Timer wheel of qh_rel. Each of the 32 slots is a 256-bit word with one bit per cache entry, and
// one slot is visited every 64-cycle tick. A visited word is cleared and its live entries are
// handed to the qh_rel pipeline one at a time, which checks their deadlines against its own state
// and links them again if a deadline is still ahead. An entry is live in one slot only, the one
// recorded for it in flops, so bits left behind by a relink are dropped when their slot comes up.
module qh_rel_wheel
  import qh_pkg::*;
#(
    parameter int unsigned TIME_W = 24
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] now,

    input  logic                 insert_valid,
    output logic [          2:0] insert_level,
    input  logic [CTX_IDX_W-1:0] insert_idx,
    input  logic [   TIME_W-1:0] insert_deadline,

    input logic                 fill_valid,
    input logic [CTX_IDX_W-1:0] fill_idx,

    output logic                 due_valid,
    input  logic                 due_ready,
    output logic [CTX_IDX_W-1:0] due_idx
);

  localparam int unsigned SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned TICK_LOG2 = 6;
  localparam int unsigned OWED_W = 5;
  localparam int unsigned GROUPS = CTX_ENTRIES / 32;
  localparam int unsigned GROUP_W = 3;

  typedef logic [CTX_ENTRIES-1:0] slot_word_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [TIME_W-1:0]    deadline;
  } insert_t;

  // Inserts wait here while a visit has the read port
  logic queue_valid;
  logic queue_pop;
  insert_t queue_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH($bits(insert_t)),
      .DEPTH(4)
  ) u_insert_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (insert_valid),
      .in_ready (queue_in_ready),
      .in_data  ({insert_idx, insert_deadline}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (insert_level)
  );

  // Ticks and visits
  logic [TICK_LOG2-1:0] tick_count;
  logic [OWED_W-1:0] owed;
  logic [SLOT_W-1:0] visit_slot;
  logic visit_go;
  logic visit_q;
  slot_word_t due_word;

  assign visit_go = (owed != '0) && (due_word == '0) && !visit_q;

  // Live link of each entry
  logic [CTX_ENTRIES-1:0] linked;
  logic [CTX_ENTRIES-1:0][SLOT_W-1:0] linked_slot;

  // Inserts go two ticks past the deadline's tick, so that a visit between the push and this
  // cycle still leaves the slot ahead of the pointer
  logic [TIME_W-1:0] ahead;
  logic [TIME_W-TICK_LOG2-1:0] ahead_ticks;
  logic [SLOT_W-1:0] offset;
  logic [SLOT_W-1:0] linked_offset;
  logic [SLOT_W-1:0] insert_slot;
  logic insert_skip;
  logic insert_go;

  assign ahead = queue_data.deadline - now;
  assign ahead_ticks = ahead[TIME_W-1:TICK_LOG2];

  always_comb begin
    if (ahead[TIME_W-1]) offset = SLOT_W'(2);
    else if (ahead_ticks >= (TIME_W - TICK_LOG2)'(SLOTS - 3)) offset = SLOT_W'(SLOTS - 1);
    else offset = SLOT_W'(ahead_ticks) + SLOT_W'(2);
  end

  assign insert_slot = visit_slot + offset;
  assign linked_offset = linked_slot[queue_data.idx] - visit_slot;

  // A live link at or before the new slot covers the deadline, because every visit rechecks
  assign insert_skip = linked[queue_data.idx] && (linked_offset <= offset);
  assign queue_pop = queue_valid && !visit_go;
  assign insert_go = queue_pop && !insert_skip;

  // Wheel RAM, read-modify-write with a one-deep bypass
  logic rd_en;
  logic [SLOT_W-1:0] rd_addr;
  slot_word_t rd_data;
  logic wr_en;
  logic [SLOT_W-1:0] wr_addr;
  slot_word_t wr_data;

  logic insert_q;
  logic [CTX_IDX_W-1:0] insert_idx_q;
  logic [SLOT_W-1:0] rd_addr_q;
  logic wr_en_q;
  logic [SLOT_W-1:0] wr_addr_q;
  slot_word_t wr_data_q;
  slot_word_t read_word;

  assign rd_en   = visit_go || insert_go;
  assign rd_addr = visit_go ? visit_slot + 1'b1 : insert_slot;

  qh_ram_1r1w #(
      .WIDTH(CTX_ENTRIES),
      .DEPTH(SLOTS)
  ) u_wheel_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // A slot reads as empty until its first write. The wheel RAM is not reset, and a stale word
  // would hand out dropped bits and hold up the visits behind it.
  logic [SLOTS-1:0] slot_written;
  logic rd_written_q;

  always_comb begin
    if (wr_en_q && wr_addr_q == rd_addr_q) read_word = wr_data_q;
    else if (rd_written_q) read_word = rd_data;
    else read_word = '0;
  end

  // A visited slot is cleared in the cycle after its read, when no insert can write
  always_comb begin
    wr_en   = 1'b0;
    wr_addr = rd_addr_q;
    wr_data = '0;
    if (visit_q) begin
      wr_en = 1'b1;
    end else if (insert_q) begin
      wr_en = 1'b1;
      wr_data = read_word;
      wr_data[insert_idx_q] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
      visit_q  <= 1'b0;
      wr_en_q  <= 1'b0;
    end else begin
      insert_q <= insert_go;
      visit_q  <= visit_go;
      wr_en_q  <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_written <= '0;
      rd_written_q <= 1'b0;
    end else begin
      if (wr_en) slot_written[wr_addr] <= 1'b1;
      rd_written_q <= slot_written[rd_addr];
    end
  end

  always_ff @(posedge clk) begin
    insert_idx_q <= queue_data.idx;
    rd_addr_q <= rd_addr;
    wr_addr_q <= wr_addr;
    wr_data_q <= wr_data;
  end

  // Lowest set bit, found a cycle ahead
  logic [GROUPS-1:0] group_any;
  logic [GROUP_W-1:0] group_pick;
  logic [4:0] bit_pick;
  logic pick_valid_q;
  logic [CTX_IDX_W-1:0] pick_q;
  logic pick_set;
  logic pick_live;
  logic pick_drop;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_any[g] = |due_word[g*32+:32];
  end

  always_comb begin
    group_pick = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) group_pick = GROUP_W'(g);
    end
  end

  always_comb begin
    bit_pick = '0;
    for (int b = 31; b >= 0; b--) begin
      if (due_word[{group_pick, 5'(b)}]) bit_pick = 5'(b);
    end
  end

  assign pick_set  = pick_valid_q && due_word[pick_q];
  assign pick_live = linked[pick_q] && (linked_slot[pick_q] == visit_slot);
  assign due_valid = pick_set && pick_live;
  assign due_idx   = pick_q;
  assign pick_drop = pick_set && !pick_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      owed <= '0;
      visit_slot <= '0;
      due_word <= '0;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      tick_count <= tick_count + 1'b1;
      if (tick_count == '1 && !visit_go && owed != '1) owed <= owed + 1'b1;
      else if (tick_count != '1 && visit_go) owed <= owed - 1'b1;

      if (visit_go) visit_slot <= visit_slot + 1'b1;

      if (visit_q) due_word <= read_word;
      else if ((due_valid && due_ready) || pick_drop) due_word[pick_q] <= 1'b0;

      pick_valid_q <= (due_word != '0) && !visit_q;
      pick_q <= {group_pick, bit_pick};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked <= '0;
      linked_slot <= '0;
    end else begin
      if (due_valid && due_ready) linked[pick_q] <= 1'b0;
      if (insert_go) begin
        linked[queue_data.idx] <= 1'b1;
        linked_slot[queue_data.idx] <= insert_slot;
      end
      if (fill_valid) linked[fill_idx] <= 1'b0;
    end
  end

endmodule
