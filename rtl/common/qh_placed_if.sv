// Packets whose every write response is back, from qh_place to qh_reseq
interface qh_placed_if;
  import qh_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CTX_IDX_W-1:0] idx;
  logic [PSN_W-1:0]     psn;
  logic                 has_record;
  qh_rcv_record_t       record;
  // A send its ring refused: nothing placed, its mark is cleared and the NAK raised
  logic                 refuse;
  qh_nak_e              refuse_reason;
  // The PSN is of the response sequence
  logic                 rsp_seq;
  // An atomic's start record: park it and leave the PSN unplaced
  logic                 hold;

  modport place(output valid, idx, psn, has_record, record, refuse, refuse_reason, rsp_seq, hold,
                input ready);
  modport reseq(input valid, idx, psn, has_record, record, refuse, refuse_reason, rsp_seq, hold,
                output ready);
endinterface
