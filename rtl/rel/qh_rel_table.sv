// Message table searches of the decide stage. Every slot's first PSN is worked out from the last
// PSN of the slot before it (or head_first for the head), and the answer, the oldest waiting
// request and the message of a NAKed or refused PSN are all found among the eight slots at once.
// The compares run on the 20 kept bits of each PSN, and whole PSNs and WQE indices are rebuilt
// only for the slots that leave the stage.
module qh_rel_table
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input logic                         resend,
    input logic         [    PSN_W-1:0] psn,
    input logic         [   LAST_W-1:0] psn2,
    input logic         [   SLOT_W-1:0] slot,
    input logic         [   LAST_W-1:0] psn_before,
    input logic         [    PSN_W-1:0] head_first,
    input logic         [    PSN_W-1:0] sent_next,
    input logic         [WQE_IDX_W-1:0] sq_comp,
    input msg_row_t                     msgs,
    input answer_word_t                 answers,
    input logic         [  COUNT_W-1:0] cnt,
    input logic         [   SLOT_W-1:0] hd,
    input logic         [    PSN_W-1:0] lookup_psn,

    // Head slot, or the stored slot of a resend pass
    output rel_msg_t                 msg_rd,
    output logic     [    PSN_W-1:0] msg_last,
    output logic     [WQE_IDX_W-1:0] msg_wqe,

    // Open read or atomic that an answer names
    output logic              answer_found,
    output logic [SLOT_W-1:0] answer_slot,

    // Oldest read or atomic that was sent and still waits for its answer
    output logic              waiting_found,
    output logic [SLOT_W-1:0] waiting_slot,
    output logic [ PSN_W-1:0] waiting_first,

    // Message of a NAKed, refused or timed-out PSN
    output logic              lookup_found,
    output logic [SLOT_W-1:0] lookup_slot,
    output logic [ PSN_W-1:0] lookup_first,

    // Resend pass still wanted
    output logic resend_held,
    output logic resend_waiting
);

  logic [MSG_TABLE-1:0][LAST_W-1:0] firsts;
  logic [LAST_W-1:0] sent_before;
  logic [LAST_W-1:0] lookup_low;

  always_comb begin
    for (int k = 0; k < MSG_TABLE; k++) begin
      if (SLOT_W'(k) == hd) firsts[k] = head_first[LAST_W-1:0];
      else firsts[k] = msgs[SLOT_W'(k)-1'b1].last_low + 1'b1;
    end
  end

  assign sent_before = sent_next[LAST_W-1:0] - 1'b1;
  assign lookup_low = lookup_psn[LAST_W-1:0];
  assign msg_rd = msgs[resend ? slot : hd];
  assign msg_last = psn_from_low(msg_rd.last_low, head_first);
  assign msg_wqe = wqe_from_low(msg_rd.wqe_low, sq_comp);

  // Answer match
  always_comb begin
    logic [SLOT_W-1:0] at;
    answer_found = 1'b0;
    answer_slot = '0;
    for (int k = 0; k < MSG_TABLE; k++) begin
      at = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt && answers[at].open &&
          ((k == 0) ? (head_first == psn) :
                      (msgs[at-1'b1].last_low == psn_before))) begin
        answer_found = 1'b1;
        answer_slot  = at;
      end
    end
  end

  // Oldest waiting request
  always_comb begin
    logic [SLOT_W-1:0] at;
    waiting_found = 1'b0;
    waiting_slot = '0;
    for (int k = MSG_TABLE - 1; k >= 0; k--) begin
      at = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt && answers[at].open && !answers[at].answered &&
          ((k == 0) ? psn_lt(head_first, sent_next) :
                      low_lt(msgs[at-1'b1].last_low, sent_before))) begin
        waiting_found = 1'b1;
        waiting_slot  = at;
      end
    end
  end

  assign waiting_first = psn_from_low(firsts[waiting_slot], head_first);

  // Lookup of a PSN: the slot whose first PSN is at or below it and whose successor's is above
  // it, or else the newest message
  always_comb begin
    logic [SLOT_W-1:0] at;
    lookup_found = 1'b0;
    lookup_slot = '0;
    for (int k = 0; k < MSG_TABLE; k++) begin
      at = hd + SLOT_W'(k);
      if (COUNT_W'(k) < cnt &&
          ((k == 0) ? !psn_lt(lookup_psn, head_first) :
                      low_lt(msgs[at-1'b1].last_low, lookup_low)) &&
          (COUNT_W'(k + 1) == cnt || !low_lt(msgs[at].last_low, lookup_low))) begin
        lookup_found = 1'b1;
        lookup_slot  = at;
      end
    end
  end

  assign lookup_first = psn_from_low(firsts[lookup_slot], head_first);

  // Resend pass. The slot must still be in the table, or its WQE index may be that of an older
  // message, and the PSN must still lie in that slot's message.
  logic [SLOT_W-1:0] resend_offset;
  logic resend_owned;

  assign resend_offset = slot - hd;
  assign resend_owned = (firsts[slot] == psn2) &&
      !low_lt(msg_rd.last_low, psn[LAST_W-1:0]);
  assign resend_held = (COUNT_W'(resend_offset) < cnt) && resend_owned;
  assign resend_waiting = answers[slot].open && !answers[slot].answered &&
      (msg_rd.last_low == psn[LAST_W-1:0]);

endmodule
