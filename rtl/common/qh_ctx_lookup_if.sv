// Context lookups by qh_sq and qh_rx
interface qh_ctx_lookup_if;
  import qh_pkg::*;

  // Request: a hit or a completed fill takes one pin of the requested kind
  logic                  req_valid;
  logic                  req_ready;
  logic [CONN_W-1:0]     req_conn;
  logic                  req_long;
  logic [3:0]            req_tag;

  // Response, in any order, never back-pressured; a miss answers once its fill is done
  logic                  resp_valid;
  logic [3:0]            resp_tag;
  qh_ctx_status_e        resp_status;
  logic [CTX_IDX_W-1:0]  resp_idx;
  qh_ctx_ro_t            resp_ro;

  modport requester(output req_valid, req_conn, req_long, req_tag, input req_ready, resp_valid,
                    resp_tag, resp_status, resp_idx, resp_ro);
  modport ctx(input req_valid, req_conn, req_long, req_tag, output req_ready, resp_valid, resp_tag,
              resp_status, resp_idx, resp_ro);
endinterface
