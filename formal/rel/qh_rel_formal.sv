// One cache entry of qh_rel's decide stage, fed back its own writes, with a window of 8 and two
// paths. The message task leaves out the chains, which do not touch the table. Chain requests of
// one VC keep within CHAIN_NEAR - 1 of each other, as the window keeps them on the chip.
module qh_rel_formal
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic [      2:0] choice,
    input logic [PSN_W-1:0] psn,
    input logic [      1:0] npkts,
    input logic             path,
    input logic             vc,
    input logic [PSN_W-1:0] cum_psn,
    input logic [PSN_W-1:0] probe,
    input logic [PSN_W-1:0] start_psn
);

  localparam int unsigned WINDOW = 8;
  localparam int unsigned PATHS = 2;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (npkts != '0);
    assume (32'(path) < PATHS);
  end

  qh_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.window = CWND_W'(WINDOW);
    cfg.retry_timeout = '1;
    cfg.retry_limit = 4'd7;
  end

  // Entry state, written back as qh_rel_store and qh_rel would
  rel_state_t st;
  chain_word_t chains;
  msg_row_t msgs;
  answer_word_t answers;
  logic [COUNT_W-1:0] cnt;
  logic [SLOT_W-1:0] hd;
  logic [READS_W-1:0] reads;
  logic fence_wait;
  logic blocked;
  logic [N_VCS-1:0][N_PATHS-1:0] chain_has;

  rel_req_t req;

  always_comb begin
    req = '0;
    req.idx = '0;
    req.psn = psn;
    req.npkts = 16'(npkts);
    req.opcode = 8'(OP_WRITE);
    req.path = PATH_W'(path);
    req.vc = vc;
    unique case (choice)
      3'd1: req.op = STEP_MSG;
      3'd2: req.op = STEP_CHAIN;
      3'd3: req.op = STEP_ADM;
      3'd4: begin
        req.op  = STEP_ACK;
        req.psn = cum_psn;
      end
      3'd5: req.op = STEP_COMPLETE;
      default: req.op = STEP_NONE;
    endcase
  end

  logic state_we;
  rel_state_t state_wr;
  logic chain_we;
  chain_word_t chain_wr;
  logic msg_we;
  rel_msg_t msg_wr;
  logic [SLOT_W-1:0] msg_wslot;
  logic answer_we;
  answer_word_t answer_wr;
  logic [COUNT_W-1:0] count_next;
  logic [READS_W-1:0] reads_next;
  logic fence_wait_next;
  logic complete_go;
  logic adm_fits;
  logic chain_fits;
  logic [CHAIN_KEEP_W-1:0] chain_diff;
  logic block_d;
  logic unblock_d;

  /* verilator lint_off PINCONNECTEMPTY */
  qh_rel_decide u_decide (
      .cfg            (cfg),
      .now            ('0),
      .req            (req),
      .psn_before     (psn[LAST_W-1:0] - 1'b1),
      .st             (st),
      .chains         (chains),
      .msgs           (msgs),
      .answers        (answers),
      .cnt            (cnt),
      .hd             (hd),
      .reads          (reads),
      .fence_wait     (fence_wait),
      .blocked        (blocked),
      .resending      (1'b0),
      .stranded       (1'b0),
      .state_we       (state_we),
      .state_wr       (state_wr),
      .chain_we       (chain_we),
      .chain_wr       (chain_wr),
      .msg_we         (msg_we),
      .msg_wr         (msg_wr),
      .msg_wslot      (msg_wslot),
      .answer_we      (answer_we),
      .answer_wr      (answer_wr),
      .count_next     (count_next),
      .reads_next     (reads_next),
      .fence_wait_next(fence_wait_next),
      .complete_go    (complete_go),
      .set_pending    (),
      .msg_fits       (),
      .msg_fenced     (),
      .adm_fits       (adm_fits),
      .chain_fits     (chain_fits),
      .chain_diff     (chain_diff),
      .pin_valid_d    (),
      .pin_acquire_d  (),
      .dirty_d        (),
      .error_d        (),
      .timeout_d      (),
      .exceeded_d     (),
      .block_d        (block_d),
      .unblock_d      (unblock_d),
      .cqe_push       (),
      .cqe_in         (),
      .rtx_push       (),
      .rtx_in         (),
      .resend_push    (),
      .resend_in      (),
      .insert_push    (),
      .insert_deadline()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The entry starts as a fill at start_psn leaves it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st <= '0;
      st.snd.una <= start_psn;
      st.snd.next_psn <= start_psn;
      st.sent_next <= start_psn;
      st.head_first <= start_psn;
      st.recover_psn <= start_psn;
      chains <= '0;
      msgs <= '0;
      answers <= '0;
      cnt <= '0;
      hd <= '0;
      reads <= '0;
      fence_wait <= 1'b0;
      blocked <= 1'b0;
      chain_has <= '0;
    end else begin
      if (state_we) st <= state_wr;
      if (chain_we) chains <= chain_wr;
      if (msg_we) msgs[msg_wslot] <= msg_wr;
      if (answer_we) answers <= answer_wr;
      cnt <= count_next;
      if (req.op == STEP_COMPLETE && complete_go) hd <= hd + 1'b1;
      reads <= reads_next;
      fence_wait <= fence_wait_next;
      if (block_d) blocked <= 1'b1;
      if (unblock_d) blocked <= 1'b0;
      if (req.op == STEP_CHAIN) chain_has[req.vc][req.path] <= 1'b1;
    end
  end

  // Reference: the last packet granted on each path and VC, and the last chain request of each VC
  logic [N_VCS-1:0][PATHS-1:0] sent_valid;
  logic [N_VCS-1:0][PATHS-1:0][PSN_W-1:0] sent_psn;
  logic [N_VCS-1:0] last_valid;
  logic [N_VCS-1:0][PSN_W-1:0] last_psn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid <= '0;
      sent_psn   <= '0;
      last_valid <= '0;
      last_psn   <= '0;
    end else if (req.op == STEP_CHAIN) begin
      sent_valid[req.vc][path] <= 1'b1;
      sent_psn[req.vc][path]   <= psn;
      last_valid[req.vc]       <= 1'b1;
      last_psn[req.vc]         <= psn;
    end
  end

  // Whole distances, and whether one is within the given span either way
  function automatic logic close_by(input logic [PSN_W-1:0] diff, input int unsigned span);
    return (diff + PSN_W'(span)) <= PSN_W'(2 * span);
  endfunction

  always_comb begin
    if (choice == 3'd2 && last_valid[vc]) assume (close_by(psn - last_psn[vc], CHAIN_NEAR - 1));
  end

  logic [PSN_W-1:0] sent_diff;

  assign sent_diff = psn - sent_psn[vc][path];

  // First PSN of each slot as written at its message start, kept beside the table. The table
  // links each slot to the one before it, and the owners of the probe PSN are found slot by slot.
  logic [MSG_TABLE-1:0][LAST_W-1:0] ghost_first;

  always_ff @(posedge clk) begin
    if (msg_we) ghost_first[msg_wslot] <= st.snd.next_psn[LAST_W-1:0];
  end

  logic [MSG_TABLE-1:0] owner;
  logic [MSG_TABLE-1:0] linked;

  always_comb begin
    logic [LAST_W-1:0] probe_low;
    logic [SLOT_W-1:0] slot;
    probe_low = probe[LAST_W-1:0];
    owner = '0;
    linked = '1;
    for (int k = 0; k < MSG_TABLE; k++) begin
      slot = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt) begin
        owner[k] = ((probe_low - ghost_first[slot]) <= (msgs[slot].last_low - ghost_first[slot]));
        linked[k] = ((msgs[slot].last_low - ghost_first[slot]) <= LAST_W'(2)) &&
            ((k == 0) ? (ghost_first[slot] == st.head_first[LAST_W-1:0]) :
                        (ghost_first[slot] == msgs[slot-1'b1].last_low + 1'b1)) &&
            ((COUNT_W'(k + 1) != cnt) || (msgs[slot].last_low + 1'b1 == st.snd.next_psn[LAST_W-1:0]));
      end
    end
  end

  logic probe_reserved;

  assign probe_reserved = (probe - st.head_first) < (st.snd.next_psn - st.head_first);

  // Properties
  logic checking;

  assign checking = rst_n && started;

`ifndef CHAINS
  a_adm_window :
  assert property (@(posedge clk) !(checking && req.op == STEP_ADM && adm_fits && !st.snd.error) ||
                   ((psn - st.snd.una) < PSN_W'(WINDOW)));
`endif

`ifndef WINDOW_ONLY
  a_one_message :
  assert property (@(posedge clk) !(checking && probe_reserved && cnt != '0) ||
                   (owner != '0 && (owner & (owner - 1'b1)) == '0));
`endif

`ifdef CHAINS
  a_chain_previous :
  assert property (@(posedge clk) !(checking && req.op == STEP_CHAIN && chain_has[vc][path] &&
                                    chain_fits && chain_diff != '0) ||
                   (sent_valid[vc][path] &&
                    (sent_diff[PSN_W-1:CHAIN_W-1] == '0 || sent_diff[PSN_W-1:CHAIN_W-1] == '1) &&
                    chain_diff[CHAIN_W-1:0] == sent_diff[CHAIN_W-1:0]));

`endif

  // Invariants that make the three inductive
  a_no_error :
  assert property (@(posedge clk) !checking || !st.snd.error);

`ifndef WINDOW_ONLY
  a_table_linked :
  assert property (@(posedge clk) !checking ||
                   (cnt <= COUNT_W'(MSG_TABLE) && linked == '1 &&
                    (cnt != '0 || st.snd.next_psn == st.head_first) &&
                    (st.snd.next_psn - st.head_first) <= PSN_W'(3) * PSN_W'(cnt)));
`endif

`ifdef CHAINS
  logic [N_VCS-1:0][PATHS-1:0] chain_ok;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      for (int p = 0; p < PATHS; p++) begin
        chain_ok[v][p] = !chain_has[v][p] ||
            (sent_valid[v][p] && last_valid[v] &&
             chains[v][p].psn_low == sent_psn[v][p][CHAIN_KEEP_W-1:0] &&
             (!chains[v][p].live || close_by(last_psn[v] - sent_psn[v][p], CHAIN_NEAR)));
      end
    end
  end

  a_chain_kept :
  assert property (@(posedge clk) !checking || chain_ok == '1);
`endif

endmodule
