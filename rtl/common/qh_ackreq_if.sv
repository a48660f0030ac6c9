// Acknowledgments for qh_tx to send, from qh_reseq
interface qh_ackreq_if;
  import qh_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CONN_W-1:0]    conn;
  logic [NODE_W-1:0]    peer_node;
  logic [CONN_W-1:0]    peer_conn;
  logic                 sprayed;
  logic [PATH_W-1:0]    path;
  logic [PSN_W-1:0]     cum_psn;
  logic                 nak;
  qh_nak_e              nak_reason;
  logic [PSN_W-1:0]     nak_psn;
  logic [N_PATHS-1:0]   marks;
  // Header bit rack with resp_epsn in bits 231:208, and bit nak_rsp: the NAK names a response PSN
  logic                 rack;
  logic [PSN_W-1:0]     resp_epsn;
  logic                 nak_rsp;

  modport reseq(output valid, conn, peer_node, peer_conn, sprayed, path, cum_psn, nak, nak_reason,
                nak_psn, marks, rack, resp_epsn, nak_rsp,
                input ready);
  modport tx(input valid, conn, peer_node, peer_conn, sprayed, path, cum_psn, nak, nak_reason, nak_psn,
             marks, rack, resp_epsn, nak_rsp, output ready);
endinterface
