// Completion entries for qh_cq to write
interface qh_cqe_if;
  import qh_pkg::*;

  logic            valid;
  logic            ready;
  logic [CQ_W-1:0] cq;
  qh_cqe_t         cqe;

  modport producer(output valid, cq, cqe, input ready);
  modport cq_unit(input valid, cq, cqe, output ready);
endinterface
