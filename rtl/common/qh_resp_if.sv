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

  modport rx(output valid, idx, hdr, operands, input ready, accepted);
  modport resp(input valid, idx, hdr, operands, output ready, accepted);
endinterface
