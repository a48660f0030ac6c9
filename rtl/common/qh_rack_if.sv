// Acknowledgments that carry a response cumulative point or NAK a response PSN, qh_rx to qh_resp
interface qh_rack_if;
  import qh_pkg::*;

  logic                    valid;
  logic                    ready;
  logic    [CTX_IDX_W-1:0] idx;

  // Requester's resp_epsn, every response PSN before it is acknowledged
  logic                    cum_valid;
  logic    [    PSN_W-1:0] cum_psn;

  // NAK that names a response PSN, lost or retry later
  logic                    nak_valid;
  qh_nak_e                 nak_reason;
  logic    [    PSN_W-1:0] nak_psn;

  modport rx(output valid, idx, cum_valid, cum_psn, nak_valid, nak_reason, nak_psn, input ready);
  modport resp(input valid, idx, cum_valid, cum_psn, nak_valid, nak_reason, nak_psn, output ready);
endinterface
