// Sizes and records shared by the qh_rel blocks
package qh_rel_pkg;
  import qh_pkg::*;

  localparam int unsigned SLOT_W = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned TIME_W = 24;
  localparam int unsigned READS_W = 3;
  localparam int unsigned RESENDS_W = 3;

  // A table slot keeps the low bits of its last PSN and WQE index. Every PSN of the table lies
  // within 8 x 65,535 of head_first, and every WQE index within 31 of sq_comp, so the dropped bits
  // are taken from those two.
  localparam int unsigned LAST_W = 20;
  localparam int unsigned WQE_LOW_W = 5;

  typedef enum logic [3:0] {
    STEP_NONE,
    STEP_GATHER,
    STEP_FILL,
    STEP_ACK,
    STEP_ANSWER,
    STEP_PROGRESS,
    STEP_LERR,
    STEP_COMPLETE,
    STEP_RESEND,
    STEP_WHEEL,
    STEP_CHAIN,
    STEP_ADM,
    STEP_MSG,
    STEP_HOLD
  } rel_step_e;

  // The fields of the context's qh_rel group. Its reserved bits are zero in every record, so they
  // are not kept and are written back as zero.
  typedef struct packed {
    logic [WQE_IDX_W-1:0] sq_comp;
    logic                 error;
    logic [3:0]           retries;
    logic [CWND_W-1:0]    cwnd;
    logic [PSN_W-1:0]     una;
    logic [PSN_W-1:0]     next_psn;
  } rel_snd_t;

  // Per-entry state word
  typedef struct packed {
    logic [PSN_W-1:0]  head_first;
    logic [PSN_W-1:0]  sent_next;
    logic [CONN_W-1:0] conn;
    logic [CQ_W-1:0]   cq;
    logic              err_done;
    qh_cqe_status_e    err_status;
    logic [PSN_W-1:0]  err_psn;
    logic [TIME_W-1:0] progress_at;
    logic              refused;
    logic [PSN_W-1:0]  refused_psn;
    logic [TIME_W-1:0] refused_at;
    logic [15:0]       pace_gap;
    logic              paced;
    logic [TIME_W-1:0] sent_at;
    logic [PSN_W-1:0]  recover_psn;
    logic [CWND_W-1:0] acked;
    rel_snd_t          snd;
  } rel_state_t;

  // Message table entry
  typedef struct packed {
    logic [LAST_W-1:0]    last_low;
    logic [7:0]           opcode;
    logic [WQE_LOW_W-1:0] wqe_low;
    logic                 flushed;
  } rel_msg_t;

  typedef rel_msg_t [MSG_TABLE-1:0] msg_row_t;

  // A chain keeps the low CHAIN_KEEP_W bits of the last PSN granted on its path and VC. Every
  // chain request of an entry drops the chains of its VC that lie more than CHAIN_NEAR PSNs from
  // its PSN, so the low bits of a kept chain always give its whole distance.
  localparam int unsigned CHAIN_KEEP_W = 12;
  localparam int unsigned CHAIN_NEAR = 2 ** (CHAIN_KEEP_W - 2);

  typedef struct packed {
    logic                    live;
    logic [CHAIN_KEEP_W-1:0] psn_low;
  } chain_t;

  // Chains of both VCs, the response sequence on VC 1
  typedef chain_t [N_VCS-1:0][N_PATHS-1:0] chain_word_t;

  // Answer state of one message-table slot. Only a read or atomic that was started outside an
  // error is open for answers.
  typedef struct packed {
    logic open;
    logic answered;
    logic remote_error;
    logic local_error;
  } rel_answer_t;

  typedef rel_answer_t [MSG_TABLE-1:0] answer_word_t;

  // One operation of the pipeline with the fields of its source
  typedef struct packed {
    rel_step_e            op;
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     psn2;
    logic [15:0]          npkts;
    logic [7:0]           opcode;
    logic [WQE_IDX_W-1:0] wqe_index;
    logic [CQ_W-1:0]      cq;
    logic                 nak;
    qh_nak_e              nak_reason;
    logic [N_PATHS-1:0]   marks;
    logic [PATH_W-1:0]    path;
    logic                 vc;
    logic                 fence;
    logic [3:0]           answer_status;
    logic                 answer_last;
    logic                 unanswered;
    logic [SLOT_W-1:0]    slot;
    qh_cqe_status_e       status;
    rel_snd_t             fill_snd;
    logic [15:0]          pace_gap;
  } rel_req_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [15:0]          pace_gap;
    logic                 sprayed;
    logic [PATH_W-1:0]    path;
    rel_snd_t             snd;
  } fill_entry_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     psn;
    qh_cqe_status_e       status;
  } lerr_entry_t;

  // The last completion of a table also carries the release of the connection's long pin
  typedef struct packed {
    logic [CQ_W-1:0]      cq;
    qh_cqe_t              cqe;
    logic [CTX_IDX_W-1:0] idx;
    logic                 unpin;
  } cqe_entry_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     first_psn;
    logic [WQE_IDX_W-1:0] wqe_index;
  } rtx_entry_t;

  // A packet to resend once its WQE index has been read
  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [CONN_W-1:0]    conn;
    logic [PSN_W-1:0]     psn;
    logic [PSN_W-1:0]     first_psn;
    logic [SLOT_W-1:0]    slot;
    // A read or atomic request resent for its missing answer, already acknowledged
    logic                 unanswered;
  } resend_entry_t;

  // A distance on the kept chain bits that stays within CHAIN_NEAR either way
  function automatic logic chain_close(input logic [CHAIN_KEEP_W-1:0] diff);
    return (diff + CHAIN_KEEP_W'(CHAIN_NEAR)) < CHAIN_KEEP_W'(2 * CHAIN_NEAR);
  endfunction

  // Congestion window, or the configured one while cwnd is unset or above it
  function automatic logic [CWND_W-1:0] window_of(input logic [CWND_W-1:0] cwnd,
                                                  input logic [CWND_W-1:0] limit);
    if (cwnd != '0 && cwnd < limit) return cwnd;
    return limit;
  endfunction

  // PSN order on the kept low bits, for two PSNs less than 2^19 apart
  function automatic logic low_lt(input logic [LAST_W-1:0] a, input logic [LAST_W-1:0] b);
    logic [LAST_W-1:0] diff;
    diff = a - b;
    return diff[LAST_W-1];
  endfunction

  // Whole PSN of kept low bits at or after base and less than 2^20 past it
  function automatic logic [PSN_W-1:0] psn_from_low(input logic [LAST_W-1:0] low,
                                                    input logic [PSN_W-1:0] base);
    logic [PSN_W-LAST_W-1:0] high;
    high = base[PSN_W-1:LAST_W] + (PSN_W - LAST_W)'(low < base[LAST_W-1:0]);
    return {high, low};
  endfunction

  // WQE index of kept low bits at or after base and less than 2^5 past it
  function automatic logic [WQE_IDX_W-1:0] wqe_from_low(input logic [WQE_LOW_W-1:0] low,
                                                        input logic [WQE_IDX_W-1:0] base);
    logic [WQE_LOW_W-1:0] offset;
    offset = low - base[WQE_LOW_W-1:0];
    return base + WQE_IDX_W'(offset);
  endfunction

  function automatic logic is_request(input logic [7:0] opcode);
    return opcode == 8'(OP_READ_REQ) || opcode == 8'(OP_FETCH_ADD) || opcode == 8'(OP_CMP_SWAP);
  endfunction

endpackage
