// Sender state requests from qh_tx to qh_rel, and retransmissions back
interface qh_rel_tx_if;
  import qh_pkg::*;

  // Message start: reserve npkts PSNs and a message table entry
  logic                 msg_valid;
  logic                 msg_ready;
  logic [CTX_IDX_W-1:0] msg_idx;
  logic [CONN_W-1:0]    msg_conn;
  logic [7:0]           msg_opcode;
  logic [WQE_IDX_W-1:0] msg_wqe_index;
  logic [15:0]          msg_npkts;
  logic [MSG_LEN_W-1:0] msg_length;
  logic [CQ_W-1:0]      msg_cq;
  logic [63:0]          msg_wr_id;

  // Answer to a message start, one per accepted request, in request order
  logic                 msg_resp_valid;
  logic                 msg_resp_ok;
  logic [PSN_W-1:0]     msg_resp_psn;

  // The connection is in error: send nothing of the message, qh_rel completes it as flushed
  logic                 msg_resp_flush;

  // A fenced message start refused while reads or atomics of the connection are open
  logic                 msg_resp_fence;
  logic                 msg_fence;

  // Admission of one packet to staging, answered in request order. Asking changes no state, because
  // qh_tx may have several requests in flight and asks again for a PSN whose answer it dropped.
  logic                 adm_valid;
  logic                 adm_ready;
  logic [CTX_IDX_W-1:0] adm_idx;
  logic [PSN_W-1:0]     adm_psn;
  logic                 adm_resp_valid;
  logic                 adm_resp_ok;

  // Path grant: qh_rel records the packet as sent and returns its chain field
  logic                 chain_valid;
  logic                 chain_ready;
  logic [CTX_IDX_W-1:0] chain_idx;
  logic [PSN_W-1:0]     chain_psn;
  logic [PATH_W-1:0]    chain_path;
  logic                 chain_vc;
  logic                 chain_retrans;
  logic                 chain_resp_valid;
  logic                 chain_resp_has;
  logic [CHAIN_W-1:0]   chain_resp_dist;

  // Local error on a message (payload read refused by qh_tpt or the host); it completes with status
  logic                 lerr_valid;
  logic [CTX_IDX_W-1:0] lerr_idx;
  logic [PSN_W-1:0]     lerr_psn;
  qh_cqe_status_e       lerr_status;

  // Retransmission of one packet, rebuilt from its work request
  logic                 rtx_valid;
  logic                 rtx_ready;
  logic [CTX_IDX_W-1:0] rtx_idx;
  logic [CONN_W-1:0]    rtx_conn;
  logic [PSN_W-1:0]     rtx_psn;
  logic [PSN_W-1:0]     rtx_first_psn;
  logic [WQE_IDX_W-1:0] rtx_wqe_index;

  // A resend taken by qh_tx has read its WQE and left, or was dropped, reported in the order taken
  logic                 rtx_done;
  logic [CTX_IDX_W-1:0] rtx_done_idx;

  // The connection of the entry moved to error
  logic                 close_valid;
  logic [CTX_IDX_W-1:0] close_idx;

  modport tx(output msg_valid, msg_idx, msg_conn, msg_opcode, msg_wqe_index, msg_npkts, msg_length,
             msg_cq, msg_wr_id, msg_fence, adm_valid, adm_idx, adm_psn, chain_valid, chain_idx, chain_psn,
             chain_path, chain_vc, chain_retrans, rtx_ready, rtx_done, rtx_done_idx, lerr_valid, lerr_idx,
             lerr_psn, lerr_status,
             input msg_ready, msg_resp_valid, msg_resp_ok, msg_resp_psn, msg_resp_flush, msg_resp_fence, adm_ready, adm_resp_valid,
             adm_resp_ok, chain_ready, chain_resp_valid, chain_resp_has, chain_resp_dist, rtx_valid,
             rtx_idx, rtx_conn, rtx_psn, rtx_first_psn, rtx_wqe_index, close_valid, close_idx);
  modport rel(input msg_valid, msg_idx, msg_conn, msg_opcode, msg_wqe_index, msg_npkts, msg_length,
              msg_cq, msg_wr_id, msg_fence, adm_valid, adm_idx, adm_psn, chain_valid, chain_idx, chain_psn,
              chain_path, chain_vc, chain_retrans, rtx_ready, rtx_done, rtx_done_idx, lerr_valid, lerr_idx,
              lerr_psn, lerr_status,
              output msg_ready, msg_resp_valid, msg_resp_ok, msg_resp_psn, msg_resp_flush, msg_resp_fence, adm_ready, adm_resp_valid,
              adm_resp_ok, chain_ready, chain_resp_valid, chain_resp_has, chain_resp_dist, rtx_valid,
              rtx_idx, rtx_conn, rtx_psn, rtx_first_psn, rtx_wqe_index, close_valid, close_idx);
endinterface
