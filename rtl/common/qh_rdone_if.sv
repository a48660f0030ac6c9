// Answered reads and atomics and response progress from qh_reseq to qh_rel, and closed entries back
interface qh_rdone_if;
  import qh_pkg::*;

  // Response record released in response PSN order, once resp_epsn has passed its packet
  logic                 rec_valid;
  logic                 rec_ready;
  logic [CTX_IDX_W-1:0] rec_idx;
  logic [PSN_W-1:0]     rec_req_psn;
  logic [3:0]           rec_status;
  logic                 rec_last;

  // resp_epsn of the entry moved, dropped when the receiver is full
  logic                 prog_valid;
  logic [CTX_IDX_W-1:0] prog_idx;

  // The connection moved to error: drop its response packets from now on
  logic                 close_valid;
  logic [CTX_IDX_W-1:0] close_idx;

  modport reseq(output rec_valid, rec_idx, rec_req_psn, rec_status, rec_last, prog_valid, prog_idx,
                input rec_ready, close_valid, close_idx);
  modport rel(input rec_valid, rec_idx, rec_req_psn, rec_status, rec_last, prog_valid, prog_idx,
              output rec_ready, close_valid, close_idx);
endinterface
