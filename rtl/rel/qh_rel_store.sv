// Read stage of qh_rel. The state, chain, answer and message-table RAMs are read at the entry of
// the request register. Writes from the decide stage are registered and reach the RAMs a cycle
// later, so the decide stage merges the two writes that the RAM word cannot hold yet.
module qh_rel_store
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read, from the request register
    input logic                 rd_state,
    input logic                 rd_chain,
    input logic                 rd_msg,
    input logic [CTX_IDX_W-1:0] rd_idx,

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
    output rel_state_t   st,
    output chain_word_t  chains,
    output answer_word_t answers,
    output msg_row_t     msgs
);

  // Write registers, which also serve as the newer bypass
  logic state_w1_valid;
  logic chain_w1_valid;
  logic answer_w1_valid;
  logic [MSG_TABLE-1:0] msg_w1_we;
  logic [CTX_IDX_W-1:0] w1_idx;
  rel_state_t state_w1;
  chain_word_t chain_w1;
  answer_word_t answer_w1;
  logic [SLOT_W-1:0] msg_w1_slot;
  rel_msg_t msg_w1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_w1_valid  <= 1'b0;
      chain_w1_valid  <= 1'b0;
      answer_w1_valid <= 1'b0;
      msg_w1_we       <= '0;
    end else begin
      state_w1_valid  <= state_we;
      chain_w1_valid  <= chain_we;
      answer_w1_valid <= answer_we;
      for (int k = 0; k < MSG_TABLE; k++) msg_w1_we[k] <= msg_we && (msg_wslot == SLOT_W'(k));
    end
  end

  always_ff @(posedge clk) begin
    w1_idx <= wr_idx;
    state_w1 <= state_wr;
    chain_w1 <= chain_wr;
    answer_w1 <= answer_wr;
    msg_w1_slot <= msg_wslot;
    msg_w1 <= msg_wr;
  end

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
      .rd_en  (rd_state),
      .rd_addr(rd_idx),
      .rd_data(state_rd),
      .wr_en  (state_w1_valid),
      .wr_addr(w1_idx),
      .wr_data(state_w1)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(chain_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_chain_ram (
      .clk    (clk),
      .rd_en  (rd_chain),
      .rd_addr(rd_idx),
      .rd_data(chain_rd),
      .wr_en  (chain_w1_valid),
      .wr_addr(w1_idx),
      .wr_data(chain_w1)
  );

  // Answer state of the eight slots, all compared at once
  qh_ram_1r1w #(
      .WIDTH($bits(answer_word_t)),
      .DEPTH(CTX_ENTRIES)
  ) u_answer_ram (
      .clk    (clk),
      .rd_en  (rd_state),
      .rd_addr(rd_idx),
      .rd_data(answer_rd),
      .wr_en  (answer_w1_valid),
      .wr_addr(w1_idx),
      .wr_data(answer_w1)
  );

  // One RAM per table slot, so the whole row is read at the entry number
  for (genvar k = 0; k < MSG_TABLE; k++) begin : g_msg
    qh_ram_1r1w #(
        .WIDTH($bits(rel_msg_t)),
        .DEPTH(CTX_ENTRIES)
    ) u_msg_ram (
        .clk    (clk),
        .rd_en  (rd_msg),
        .rd_addr(rd_idx),
        .rd_data(msg_rd[k]),
        .wr_en  (msg_w1_we[k]),
        .wr_addr(w1_idx),
        .wr_data(msg_w1)
    );
  end

  // Copies of the write registers for the merge, loaded only with a write. The RAM pins load the
  // write registers heavily, so the merge gets registers of its own.
  logic [CTX_IDX_W-1:0] b1_idx;
  rel_state_t state_b1;
  chain_word_t chain_b1;
  answer_word_t answer_b1;
  rel_msg_t msg_b1;

  always_ff @(posedge clk) begin
    if (state_we || chain_we || answer_we || msg_we) b1_idx <= wr_idx;
    if (state_we) state_b1 <= state_wr;
    if (chain_we) chain_b1 <= chain_wr;
    if (answer_we) answer_b1 <= answer_wr;
    if (msg_we) msg_b1 <= msg_wr;
  end

  // Older bypass, the write that the RAM takes in the cycle of the read
  logic state_w2_valid;
  logic chain_w2_valid;
  logic answer_w2_valid;
  logic msg_w2_valid;
  rel_state_t state_w2;
  chain_word_t chain_w2;
  answer_word_t answer_w2;
  logic [SLOT_W-1:0] msg_w2_slot;
  rel_msg_t msg_w2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_w2_valid  <= 1'b0;
      chain_w2_valid  <= 1'b0;
      answer_w2_valid <= 1'b0;
      msg_w2_valid    <= 1'b0;
    end else begin
      state_w2_valid  <= state_w1_valid;
      chain_w2_valid  <= chain_w1_valid;
      answer_w2_valid <= answer_w1_valid;
      msg_w2_valid    <= (msg_w1_we != '0);
    end
  end

  always_ff @(posedge clk) begin
    state_w2 <= state_b1;
    chain_w2 <= chain_b1;
    answer_w2 <= answer_b1;
    msg_w2_slot <= msg_w1_slot;
    msg_w2 <= msg_b1;
  end

  // Entry matches, worked out a cycle ahead from the registered numbers so that only a register
  // drives each merge select
  logic hit1;
  logic hit2;

  always_ff @(posedge clk) begin
    hit1 <= (wr_idx == rd_idx);
    hit2 <= (b1_idx == rd_idx);
  end

  // Merge, the newer write first
  always_comb begin
    st = state_rd;
    if (state_w2_valid && hit2) st = state_w2;
    if (state_w1_valid && hit1) st = state_b1;

    chains = chain_rd;
    if (chain_w2_valid && hit2) chains = chain_w2;
    if (chain_w1_valid && hit1) chains = chain_b1;

    answers = answer_rd;
    if (answer_w2_valid && hit2) answers = answer_w2;
    if (answer_w1_valid && hit1) answers = answer_b1;

    msgs = msg_rd;
    if (msg_w2_valid && hit2) msgs[msg_w2_slot] = msg_w2;
    if ((msg_w1_we != '0) && hit1) msgs[msg_w1_slot] = msg_b1;
  end

endmodule
