// Pending bitmap of qh_sq, one bit per connection waiting for a slot. A two-level summary finds
// the next non-empty word from a rotating start, and every set or take is a read-modify-write of
// one 64-bit word.
module qh_sq_pending
  import qh_pkg::*;
  import qh_sq_pkg::*;
#(
    parameter int unsigned SET_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Unblocked connections, taken every cycle
    input logic              unblock_valid,
    input logic [CONN_W-1:0] unblock_conn,

    // Connections that found no free slot
    input  logic              set_valid,
    output logic              set_ready,
    input  logic [CONN_W-1:0] set_conn,

    // Promotion: take the lowest pending connection of the next non-empty word
    input  logic              take_allowed,
    output logic              take_start,
    output logic              result_valid,
    output logic              result_found,
    output logic [CONN_W-1:0] result_conn,

    output logic pending_any
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned BIT_W = $clog2(WORD_W);
  localparam int unsigned N_WORDS = N_CONNS / WORD_W;
  localparam int unsigned WORD_IDX_W = $clog2(N_WORDS);
  localparam int unsigned GROUP_W = 32;
  localparam int unsigned N_GROUPS = N_WORDS / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(N_GROUPS);
  localparam int unsigned SLOT_IN_GROUP_W = $clog2(GROUP_W);

  typedef enum logic [1:0] {
    OP_NONE,
    OP_SET,
    OP_TAKE
  } op_e;

  function automatic logic [BIT_W-1:0] lowest64(input logic [WORD_W-1:0] vec);
    logic [BIT_W-1:0] pos;
    pos = '0;
    for (int i = WORD_W - 1; i >= 0; i--) begin
      if (vec[i]) pos = BIT_W'(i);
    end
    return pos;
  endfunction

  logic [N_GROUPS-1:0][GROUP_W-1:0] summary;
  logic [N_GROUPS-1:0] group_any;
  logic [WORD_IDX_W-1:0] start_word;

  // Connections waiting for the RMW port
  logic set_q_valid;
  logic set_q_pop;
  logic [CONN_W-1:0] set_q_conn;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SET_DEPTH+1)-1:0] set_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH(CONN_W),
      .DEPTH(SET_DEPTH)
  ) u_set_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (set_valid),
      .in_ready (set_ready),
      .in_data  (set_conn),
      .out_valid(set_q_valid),
      .out_ready(set_q_pop),
      .out_data (set_q_conn),
      .count    (set_q_count)
  );

  // Rotating search over the summary
  logic [GROUP_IDX_W-1:0] start_group;
  logic [SLOT_IN_GROUP_W-1:0] start_slot;
  logic [GROUP_W-1:0] here_bits;
  logic [N_GROUPS-1:0] later_groups;
  logic [GROUP_IDX_W-1:0] later_group;
  logic [GROUP_IDX_W-1:0] first_group;
  logic [WORD_IDX_W-1:0] scan_word;
  logic scan_any;
  logic [WORD_IDX_W-1:0] scan_word_q;
  logic scan_any_q;

  for (genvar g = 0; g < N_GROUPS; g++) begin : g_group_any
    assign group_any[g] = |summary[g];
  end

  assign start_group = start_word[WORD_IDX_W-1-:GROUP_IDX_W];
  assign start_slot = start_word[SLOT_IN_GROUP_W-1:0];
  assign here_bits = summary[start_group] & ({GROUP_W{1'b1}} << start_slot);
  assign later_groups = group_any &
      ~({N_GROUPS{1'b1}} >> (GROUP_IDX_W'(N_GROUPS - 1) - start_group));
  assign later_group = lowest32(later_groups);
  assign first_group = lowest32(group_any);
  assign scan_any = |group_any;

  always_comb begin
    if (|here_bits) begin
      scan_word = {start_group, lowest32(here_bits)};
    end else if (|later_groups) begin
      scan_word = {later_group, lowest32(summary[later_group])};
    end else begin
      scan_word = {first_group, lowest32(summary[first_group])};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_word_q <= '0;
      scan_any_q  <= 1'b0;
    end else begin
      scan_word_q <= scan_word;
      scan_any_q  <= scan_any;
    end
  end

  // Issue stage
  op_e issue_op;
  logic [WORD_IDX_W-1:0] issue_word;
  logic [BIT_W-1:0] issue_bit;
  op_e rmw_op;
  logic [WORD_IDX_W-1:0] rmw_word;
  logic [BIT_W-1:0] rmw_bit;

  assign take_start = !unblock_valid && !set_q_valid && take_allowed && scan_any_q &&
      (rmw_op != OP_TAKE);
  assign set_q_pop = !unblock_valid && set_q_valid;

  always_comb begin
    issue_op   = OP_NONE;
    issue_word = scan_word_q;
    issue_bit  = '0;
    if (unblock_valid) begin
      issue_op   = OP_SET;
      issue_word = unblock_conn[CONN_W-1:BIT_W];
      issue_bit  = unblock_conn[BIT_W-1:0];
    end else if (set_q_valid) begin
      issue_op   = OP_SET;
      issue_word = set_q_conn[CONN_W-1:BIT_W];
      issue_bit  = set_q_conn[BIT_W-1:0];
    end else if (take_start) begin
      issue_op = OP_TAKE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rmw_op   <= OP_NONE;
      rmw_word <= '0;
      rmw_bit  <= '0;
    end else begin
      rmw_op   <= issue_op;
      rmw_word <= issue_word;
      rmw_bit  <= issue_bit;
    end
  end

  // Bitmap words. The RMW result is written a cycle later from flops, so it feeds no macro pin
  // through the search of the word.
  logic [WORD_W-1:0] ram_rdata;
  logic [WORD_W-1:0] old_word;
  logic [WORD_W-1:0] new_word;
  logic wr_en;
  logic wq_valid;
  logic [WORD_IDX_W-1:0] wq_word;
  logic [WORD_W-1:0] wq_data;
  logic last_wr_valid;
  logic [WORD_IDX_W-1:0] last_wr_word;
  logic [WORD_W-1:0] last_wr_data;
  logic [BIT_W-1:0] take_bit;

  qh_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(N_WORDS)
  ) u_bitmap (
      .clk    (clk),
      .rd_en  (issue_op != OP_NONE),
      .rd_addr(issue_word),
      .rd_data(ram_rdata),
      .wr_en  (wq_valid),
      .wr_addr(wq_word),
      .wr_data(wq_data)
  );

  // A read misses the write of its own cycle and the one of the cycle before, which are the two
  // previous RMWs. The RAM is never cleared, so a word whose summary bit is zero is taken as zero
  // without looking at it.
  always_comb begin
    if (wq_valid && wq_word == rmw_word) old_word = wq_data;
    else if (last_wr_valid && last_wr_word == rmw_word) old_word = last_wr_data;
    else if (!summary[rmw_word[WORD_IDX_W-1-:GROUP_IDX_W]][rmw_word[SLOT_IN_GROUP_W-1:0]])
      old_word = '0;
    else old_word = ram_rdata;
  end

  assign take_bit = lowest64(old_word);
  assign wr_en = (rmw_op != OP_NONE);

  always_comb begin
    new_word = old_word;
    if (rmw_op == OP_SET) new_word[rmw_bit] = 1'b1;
    else if (rmw_op == OP_TAKE && |old_word) new_word[take_bit] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_valid <= 1'b0;
      wq_word <= '0;
      wq_data <= '0;
      last_wr_valid <= 1'b0;
      last_wr_word <= '0;
      last_wr_data <= '0;
      summary <= '0;
      start_word <= '0;
    end else begin
      wq_valid <= wr_en;
      wq_word <= rmw_word;
      wq_data <= new_word;
      last_wr_valid <= wq_valid;
      last_wr_word  <= wq_word;
      last_wr_data  <= wq_data;
      if (wr_en) begin
        summary[rmw_word[WORD_IDX_W-1-:GROUP_IDX_W]][rmw_word[SLOT_IN_GROUP_W-1:0]] <= |new_word;
      end
      if (rmw_op == OP_TAKE) start_word <= rmw_word + 1'b1;
    end
  end

  assign result_valid = (rmw_op == OP_TAKE);
  assign result_found = |old_word;
  assign result_conn  = {rmw_word, take_bit};

  assign pending_any  = scan_any || set_q_valid || (rmw_op == OP_SET) || unblock_valid;

endmodule
