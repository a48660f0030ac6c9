// Read and atomic requests from qh_rx to qh_resp
interface qh_resp_if;
  import qh_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CTX_IDX_W-1:0] idx;
  qh_hdr_t              hdr;
  logic [127:0]         operands;

  // Refusal answer: full responder, the mark must then be cleared
  logic                 accepted;

  // Payload bytes 16 to 31, the sink of an atomic
  logic [127:0]         operands_hi;

  // Translated address of an atomic's 8 bytes, and the connection's path and domain
  logic [AXI_AW-1:0]    paddr;
  logic [PATH_W-1:0]    path;
  logic                 sprayed;
  logic [PD_W-1:0]      pd;

  // The PSN equalled epsn at the sequence check
  logic                 at_epsn;

  // Answer, one cycle after the handshake
  logic                   answer_valid;
  logic [RSP_ENTRY_W-1:0] entry;

  modport rx(output valid, idx, hdr, operands, operands_hi, paddr, path, sprayed, pd, at_epsn,
             input ready, accepted, answer_valid, entry);
  modport resp(input valid, idx, hdr, operands, operands_hi, paddr, path, sprayed, pd, at_epsn,
               output ready, accepted, answer_valid, entry);
endinterface
