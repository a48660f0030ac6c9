// Acknowledgments and NAKs received by qh_rx, for qh_rel
interface qh_ack_if;
  import qh_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CTX_IDX_W-1:0] idx;
  logic [CONN_W-1:0]    conn;
  logic [PSN_W-1:0]     cum_psn;
  logic                 nak;
  qh_nak_e              nak_reason;
  logic [PSN_W-1:0]     nak_psn;
  logic [N_PATHS-1:0]   marks;

  modport rx(output valid, idx, conn, cum_psn, nak, nak_reason, nak_psn, marks, input ready);
  modport rel(input valid, idx, conn, cum_psn, nak, nak_reason, nak_psn, marks, output ready);
endinterface
