// Read stage of qh_rel. The state, chain, answer and message-table RAMs are read at the entry of
// the request register, and the words reach the decide stage merged with the write the decide
// stage made in the cycle of the read, which the RAMs do not return yet.
module qh_rel_store
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read, from the request register
    input rel_step_e                 rd_op,
    input logic      [CTX_IDX_W-1:0] rd_idx,

    // Write, from the decide stage
    input logic         [CTX_IDX_W-1:0] wr_idx,
    input logic                         state_we,
    input rel_state_t                   state_wr,
    input logic                         chain_we,
    input chain_word_t                  chain_wr,
    input logic                         answer_we,
    input answer_word_t                 answer_wr,
    input logic                         msg_we,
    input logic         [   SLOT_W-1:0] msg_wslot,
    input rel_msg_t                     msg_wr,

    // Words of the entry in the decide stage
    input  logic         [CTX_IDX_W-1:0] decide_idx,
    output rel_state_t                   st,
    output chain_word_t                  chains,
    output answer_word_t                 answers,
    output msg_row_t                     msgs
);

  logic any_rd;
  logic chain_rd_en;
  logic msg_rd_en;

  assign any_rd = (rd_op != STEP_NONE);
  assign chain_rd_en = (rd_op == STEP_CHAIN);
  assign msg_rd_en = (rd_op == STEP_COMPLETE) || (rd_op == STEP_WHEEL) ||
      (rd_op == STEP_RESEND) || (rd_op == STEP_ACK) || (rd_op == STEP_ANSWER);

  // RAMs
  rel_state_t state_rd;
  chain_word_t chain_rd;
  answer_word_t answer_rd;
  msg_row_t msg_rd;

  qh_ram_1r1w #(
      .WIDTH($bits(rel_state_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (any_rd),
      .rd_addr(rd_idx),
      .rd_data(state_rd),
      .wr_en  (state_we),
      .wr_addr(wr_idx),
      .wr_data(state_wr)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(chain_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_chain_ram (
      .clk    (clk),
      .rd_en  (chain_rd_en),
      .rd_addr(rd_idx),
      .rd_data(chain_rd),
      .wr_en  (chain_we),
      .wr_addr(wr_idx),
      .wr_data(chain_wr)
  );

  // Answer state of the eight slots, all compared at once
  qh_ram_1r1w #(
      .WIDTH($bits(answer_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_answer_ram (
      .clk    (clk),
      .rd_en  (any_rd),
      .rd_addr(rd_idx),
      .rd_data(answer_rd),
      .wr_en  (answer_we),
      .wr_addr(wr_idx),
      .wr_data(answer_wr)
  );

  // One RAM per table slot, so the whole row is read at the entry number
  for (genvar k = 0; k < MSG_TABLE; k++) begin : g_msg
    qh_ram_1r1w #(
        .WIDTH($bits(rel_msg_t)),
        .DEPTH(CTX_ENTRIES)
    ) u_msg_ram (
        .clk    (clk),
        .rd_en  (msg_rd_en),
        .rd_addr(rd_idx),
        .rd_data(msg_rd[k]),
        .wr_en  (msg_we && msg_wslot == SLOT_W'(k)),
        .wr_addr(wr_idx),
        .wr_data(msg_wr)
    );
  end

  // Bypass of the last cycle's writes
  logic state_byp_valid;
  logic chain_byp_valid;
  logic answer_byp_valid;
  logic msg_byp_valid;
  logic [CTX_IDX_W-1:0] byp_idx;
  rel_state_t state_byp;
  chain_word_t chain_byp;
  answer_word_t answer_byp;
  logic [SLOT_W-1:0] msg_byp_slot;
  rel_msg_t msg_byp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_byp_valid  <= 1'b0;
      chain_byp_valid  <= 1'b0;
      answer_byp_valid <= 1'b0;
      msg_byp_valid    <= 1'b0;
    end else begin
      state_byp_valid  <= state_we;
      chain_byp_valid  <= chain_we;
      answer_byp_valid <= answer_we;
      msg_byp_valid    <= msg_we;
    end
  end

  always_ff @(posedge clk) begin
    byp_idx <= wr_idx;
    state_byp <= state_wr;
    chain_byp <= chain_wr;
    answer_byp <= answer_wr;
    msg_byp_slot <= msg_wslot;
    msg_byp <= msg_wr;
  end

  logic byp_hit;

  assign byp_hit = (byp_idx == decide_idx);
  assign st = (state_byp_valid && byp_hit) ? state_byp : state_rd;
  assign chains = (chain_byp_valid && byp_hit) ? chain_byp : chain_rd;
  assign answers = (answer_byp_valid && byp_hit) ? answer_byp : answer_rd;

  always_comb begin
    msgs = msg_rd;
    if (msg_byp_valid && byp_hit) msgs[msg_byp_slot] = msg_byp;
  end

endmodule
