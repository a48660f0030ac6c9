// Translation and protection checks by qh_tpt for one requester
interface qh_tpt_if;
  import qh_pkg::*;

  // Request: len bytes from offset within the region of key
  logic               req_valid;
  logic               req_ready;
  logic [3:0]         req_tag;
  logic [KEY_W-1:0]   req_key;
  logic [PD_W-1:0]    req_pd;
  logic [4:0]         req_access;
  logic [ROFF_W-1:0]  req_offset;
  logic [PLEN_W-1:0]  req_len;
  // Check-only: region checks over req_long_len bytes, no page-list read (a read request)
  logic               req_check_only;
  logic [RSP_LEN_W-1:0] req_long_len;
  // The position fbo + offset must be a multiple of 8 (an atomic)
  logic               req_align8;

  // Response, in any order, never back-pressured; seg_len bytes are contiguous from paddr
  logic               resp_valid;
  logic [3:0]         resp_tag;
  qh_tpt_status_e     resp_status;
  logic [AXI_AW-1:0]  resp_paddr;
  logic [PLEN_W-1:0]  resp_seg_len;

  modport requester(output req_valid, req_tag, req_key, req_pd, req_access, req_offset, req_len,
                    req_check_only, req_long_len, req_align8,
                    input req_ready, resp_valid, resp_tag, resp_status, resp_paddr, resp_seg_len);
  modport tpt(input req_valid, req_tag, req_key, req_pd, req_access, req_offset, req_len,
              req_check_only, req_long_len, req_align8,
              output req_ready, resp_valid, resp_tag, resp_status, resp_paddr, resp_seg_len);
endinterface
