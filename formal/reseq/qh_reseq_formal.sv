// One entry of the qh_reseq stages 1 and 2, fed back its own writes, watched at one free PSN
module qh_reseq_formal
  import qh_pkg::*;
  import qh_reseq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic [        2:0] choice,
    input logic [  PSN_W-1:0] psn,
    input logic [        8:0] chain,
    input logic               chain_valid,
    input logic               rsp,
    input logic               refuse,
    input logic               hold,
    input logic               access,
    input logic [ PATH_W-1:0] path,
    input logic [N_PATHS-1:0] late_marks,
    input logic               busy_refused,
    input logic [ HELD_W-1:0] pool_held,
    input logic               sent_nak,
    input logic               sent_nak_rsp,
    input logic               sent_lost,
    input logic [  PSN_W-1:0] sent_nak_psn,
    input logic               sent_renew,

    // Watched PSN, held for the whole trace, and the entry's first cumulative points
    input logic [PSN_W-1:0] watch,
    input logic [PSN_W-1:0] first_epsn,
    input logic [PSN_W-1:0] first_resp_epsn
);

  logic             started = 1'b0;
  logic [PSN_W-1:0] watch_q;
  logic [PSN_W-1:0] first_epsn_q;
  logic [PSN_W-1:0] first_resp_epsn_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
    first_epsn_q <= first_epsn;
    first_resp_epsn_q <= first_resp_epsn;
  end

  // PSNs stay within 8 of the first cumulative points, so that the solver sees a few live bits
  always_comb begin
    assume (rst_n == started);
    if (started)
      assume (watch == watch_q && first_epsn == first_epsn_q &&
                         first_resp_epsn == first_resp_epsn_q);
    assume (PSN_W'(watch - first_epsn) < PSN_W'(8));
    assume (PSN_W'(psn - (rsp ? first_resp_epsn : first_epsn)) < PSN_W'(8));
    assume (PSN_W'(sent_nak_psn - (sent_nak_rsp ? first_resp_epsn : first_epsn)) < PSN_W'(8));
    assume ($signed(chain) > -9'sd8 && $signed(chain) < 9'sd8);
  end

  // Stage 0, one operation every other cycle as the busy test of qh_reseq gives for one entry
  reseq_step_e s0_op;
  reseq_step_e s1_op;
  op_req_t     s0_req;

  always_comb begin
    unique case (choice)
      3'd1: s0_op = STEP_CHECK;
      3'd2: s0_op = STEP_PLACED;
      3'd3: s0_op = STEP_CLEAR;
      3'd4: s0_op = STEP_NAK;
      3'd5: s0_op = STEP_ACKSENT;
      3'd6: s0_op = STEP_MARK;
      default: s0_op = STEP_NONE;
    endcase
    if (s1_op != STEP_NONE || !rst_n) s0_op = STEP_NONE;

    s0_req = '0;
    s0_req.psn = psn;
    s0_req.pred = psn - {{(PSN_W - CHAIN_W) {chain[CHAIN_W-1]}}, chain};
    s0_req.chain_valid = chain_valid;
    s0_req.rsp = rsp && (s0_op == STEP_CHECK || s0_op == STEP_PLACED || s0_op == STEP_CLEAR);
    s0_req.reason = access ? NAK_ACCESS : NAK_RETRY_LATER;
    s0_req.refuse = refuse && !rsp;
    s0_req.refuse_reason = access ? NAK_ACCESS : NAK_RETRY_LATER;
    s0_req.hold = hold && !rsp;
    s0_req.path = path;
    s0_req.sent_nak = sent_nak;
    s0_req.sent_nak_rsp = sent_nak_rsp;
    s0_req.sent_reason = sent_lost ? NAK_LOST : (access ? NAK_ACCESS : NAK_RETRY_LATER);
    s0_req.sent_nak_psn = sent_nak_psn;
  end

  // The entry's RAM words, read in stage 0 and written in stage 2
  rcv_state_t  state_mem;
  qh_ctx_win_t win_mem;
  rsp_win_t    rwin_mem;
  owed_t       owed_mem;
  rcv_state_t  state_rd;
  qh_ctx_win_t win_rd;
  rsp_win_t    rwin_rd;
  owed_t       owed_rd;
  rcv_state_t  state_wr;
  qh_ctx_win_t win_wr;
  rsp_win_t    rwin_wr;
  owed_t       owed_wr;
  logic        s2_we;
  stage2_t     s2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_mem <= '0;
      state_mem.epsn <= first_epsn;
      state_mem.resp_epsn <= first_resp_epsn;
      win_mem <= '0;
      rwin_mem <= '0;
      owed_mem <= '0;
    end else if (s2_we) begin
      state_mem <= state_wr;
      win_mem   <= win_wr;
      rwin_mem  <= rwin_wr;
      owed_mem  <= owed_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_op != STEP_NONE) begin
      state_rd <= state_mem;
      win_rd   <= win_mem;
      rwin_rd  <= rwin_mem;
      owed_rd  <= owed_mem;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic           [CTX_IDX_W-1:0] s1_idx;
  rcv_state_t                     s1_state;
  qh_ctx_win_t                    s1_win;
  logic           [    PSN_W-1:0] s1_pred;
  logic                           s1_rsp;
  logic                           s2_reserve;
  logic                           chk_resp_valid;
  qh_chk_result_e                 chk_resp_result;
  logic                           chk_resp_at_epsn;
  logic                           s2_overflow;
  owed_t                          s1_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_reseq_apply u_apply (
      .clk             (clk),
      .rst_n           (rst_n),
      .s0_op           (s0_op),
      .s0_idx          ('0),
      .s0_req          (s0_req),
      .state_rd        (state_rd),
      .win_rd          (win_rd),
      .rwin_rd         (rwin_rd),
      .owed_rd         (owed_rd),
      .late_marks      (late_marks),
      .pool_held       (pool_held),
      .s1_busy_refused (busy_refused),
      .sent_renew      (sent_renew),
      .s1_op           (s1_op),
      .s1_idx          (s1_idx),
      .s1_state        (s1_state),
      .s1_win          (s1_win),
      .s1_pred         (s1_pred),
      .s1_rsp          (s1_rsp),
      .s2              (s2),
      .s2_reserve      (s2_reserve),
      .s2_we           (s2_we),
      .state_wr        (state_wr),
      .win_wr          (win_wr),
      .rwin_wr         (rwin_wr),
      .owed_wr         (owed_wr),
      .s2_overflow     (s2_overflow),
      .s1_owed         (s1_owed),
      .chk_resp_valid  (chk_resp_valid),
      .chk_resp_result (chk_resp_result),
      .chk_resp_at_epsn(chk_resp_at_epsn)
  );

  // What happened to the watched request PSN, from the operations that left stage 2
  logic marked;
  logic placed;
  logic marked_next;
  logic placed_next;
  logic at_watch;
  logic new_mark;
  logic passes;
  logic placing;
  logic [PSN_W-1:0] old_offset;
  logic [PSN_W-1:0] new_offset;

  assign at_watch = !s2.rsp && s2.psn == watch;
  assign new_mark = s2.op == STEP_CHECK && s2.result == CHK_NEW && at_watch;
  assign placing = s2.op == STEP_PLACED && at_watch && !s2.refuse && !s2.hold;
  assign old_offset = watch - s2.state.epsn;
  assign new_offset = watch - state_wr.epsn;
  assign passes = s2_we && !old_offset[PSN_W-1] && new_offset[PSN_W-1];

  always_comb begin
    marked_next = marked;
    placed_next = placed;
    if (new_mark) marked_next = 1'b1;
    if (s2.op == STEP_CLEAR && at_watch) marked_next = 1'b0;
    if (s2.op == STEP_PLACED && at_watch && s2.refuse) marked_next = 1'b0;
    if (placing && marked) placed_next = 1'b1;
    if (passes || !marked_next) placed_next = 1'b0;
    if (passes) marked_next = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= 1'b0;
      placed <= 1'b0;
    end else begin
      marked <= marked_next;
      placed <= placed_next;
    end
  end

  // The bench places, clears and refuses only a marked PSN, and qh_rx NAKs only one it cleared
  always_comb begin
    if (rst_n && s0_op == STEP_PLACED && !s0_req.rsp && psn == watch) assume (marked_next);
    if (rst_n && s0_op == STEP_CLEAR && !s0_req.rsp && psn == watch) assume (marked_next);
    if (rst_n && s0_op == STEP_NAK && psn == watch) assume (!marked_next);
  end

  // No owed slot names the watched PSN while it is marked
  logic watch_owed;

  always_comb begin
    watch_owed = 1'b0;
    for (int i = 0; i < OWED_SLOTS; i++) begin
      if (owed_wr.slot[i].valid && !owed_wr.slot[i].rsp && owed_wr.slot[i].psn == watch[7:0])
        watch_owed = 1'b1;
    end
  end

  // Each PSN is marked once until it is cleared, refused or passed. The cumulative point moves
  // only over a PSN that is marked and placed. No NAK names a marked PSN.
  always_comb begin
    if (rst_n) begin
      assert (!(new_mark && marked));
      assert (!passes || (marked && (placed || placing)));
      assert (!(s2_we && state_wr.nak && !state_wr.nak_rsp && state_wr.nak_psn == watch &&
                marked_next));
      assert (!(s2_we && watch_owed && marked_next));
    end
  end

endmodule
