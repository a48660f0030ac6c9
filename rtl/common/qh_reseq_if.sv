// Sequence checks by qh_rx against the window kept in qh_reseq
interface qh_reseq_if;
  import qh_pkg::*;

  // Check and mark: a new PSN is marked received
  logic                 chk_valid;
  logic                 chk_ready;
  logic [CTX_IDX_W-1:0] chk_idx;
  logic [PSN_W-1:0]     chk_psn;
  logic                 chk_resp_valid;
  qh_chk_result_e       chk_resp_result;

  // Clear the mark of a packet refused after the check (retry later, protection fault)
  logic                 clr_valid;
  logic [CTX_IDX_W-1:0] clr_idx;
  logic [PSN_W-1:0]     clr_psn;

  // Acknowledge again, for a duplicate
  logic                 reack_valid;
  logic [CTX_IDX_W-1:0] reack_idx;

  // NAK to send on a connection, dropped when one is already waiting
  logic                 nak_valid;
  logic [CTX_IDX_W-1:0] nak_idx;
  qh_nak_e              nak_reason;
  logic [PSN_W-1:0]     nak_psn;

  // Congestion mark seen on a packet of this connection
  logic                 mark_valid;
  logic [CTX_IDX_W-1:0] mark_idx;
  logic [PATH_W-1:0]    mark_path;

  modport rx(output chk_valid, chk_idx, chk_psn, clr_valid, clr_idx, clr_psn, reack_valid, reack_idx,
             nak_valid, nak_idx, nak_reason, nak_psn, mark_valid, mark_idx, mark_path,
             input chk_ready, chk_resp_valid, chk_resp_result);
  modport reseq(input chk_valid, chk_idx, chk_psn, clr_valid, clr_idx, clr_psn, reack_valid, reack_idx,
                nak_valid, nak_idx, nak_reason, nak_psn, mark_valid, mark_idx, mark_path,
                output chk_ready, chk_resp_valid, chk_resp_result);
endinterface
