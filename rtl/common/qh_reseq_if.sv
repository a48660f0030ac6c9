// Sequence checks by qh_rx against the window kept in qh_reseq
interface qh_reseq_if;
  import qh_pkg::*;

  // Check and mark: a new PSN is marked received
  logic                 chk_valid;
  logic                 chk_ready;
  logic [CTX_IDX_W-1:0] chk_idx;
  logic [PSN_W-1:0]     chk_psn;
  logic                 chk_chain_valid;
  logic [CHAIN_W-1:0]   chk_chain;
  logic                 chk_record;
  logic                 chk_rsp_seq;
  logic                 chk_resp_valid;
  qh_chk_result_e       chk_resp_result;
  logic                 chk_resp_at_epsn;

  // Clear the mark of a packet refused after the check (retry later, protection fault)
  logic                 clr_valid;
  logic [CTX_IDX_W-1:0] clr_idx;
  logic [PSN_W-1:0]     clr_psn;
  logic                 clr_record;
  logic                 clr_rsp_seq;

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

  // Retry-later NAK for a packet whose lookup answered busy, built from its header alone
  logic                 busy_nak_valid;
  logic                 busy_nak_room;
  logic [CONN_W-1:0]    busy_nak_conn;
  logic [NODE_W-1:0]    busy_nak_peer_node;
  logic [CONN_W-1:0]    busy_nak_peer_conn;
  logic [PATH_W-1:0]    busy_nak_path;
  logic [PSN_W-1:0]     busy_nak_psn;
  logic                 busy_nak_rsp;

  modport rx(output chk_valid, chk_idx, chk_psn, clr_valid, clr_idx, clr_psn, reack_valid, reack_idx,
             nak_valid, nak_idx, nak_reason, nak_psn, mark_valid, mark_idx, mark_path,
             chk_chain_valid, chk_chain, chk_record, clr_record, busy_nak_valid, busy_nak_conn,
             busy_nak_peer_node, busy_nak_peer_conn, busy_nak_path, busy_nak_psn,
             chk_rsp_seq, clr_rsp_seq, busy_nak_rsp,
             input chk_ready, chk_resp_valid, chk_resp_result, chk_resp_at_epsn, busy_nak_room);
  modport reseq(input chk_valid, chk_idx, chk_psn, clr_valid, clr_idx, clr_psn, reack_valid, reack_idx,
                nak_valid, nak_idx, nak_reason, nak_psn, mark_valid, mark_idx, mark_path,
                chk_chain_valid, chk_chain, chk_record, clr_record, busy_nak_valid, busy_nak_conn,
                busy_nak_peer_node, busy_nak_peer_conn, busy_nak_path, busy_nak_psn,
                chk_rsp_seq, clr_rsp_seq, busy_nak_rsp,
                output chk_ready, chk_resp_valid, chk_resp_result, chk_resp_at_epsn,
                       busy_nak_room);
endinterface
