// Packets whose every write response is back, from qh_place to qh_reseq
interface qh_placed_if;
  import qh_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CTX_IDX_W-1:0] idx;
  logic [PSN_W-1:0]     psn;
  logic                 has_record;
  qh_rcv_record_t       record;

  modport place(output valid, idx, psn, has_record, record, input ready);
  modport reseq(input valid, idx, psn, has_record, record, output ready);
endinterface
