// Completion entries for qh_cq to write
interface qh_cqe_if;
  import qh_pkg::*;

  logic            valid;
  logic            ready;
  logic [CQ_W-1:0] cq;
  qh_cqe_t         cqe;

  // Cache entry of a send-queue completion's connection, zero from qh_reseq
  logic [CTX_IDX_W-1:0] ctx_idx;

  // A send-queue completion entering the producer's queue, with its cache entry while still pinned
  logic                 queued;
  logic [CTX_IDX_W-1:0] queued_idx;

  modport producer(output valid, cq, cqe, ctx_idx, queued, queued_idx, input ready);
  modport cq_unit(input valid, cq, cqe, ctx_idx, queued, queued_idx, output ready);
endinterface
