// Read channel between one AXI client and the arbiter in qh_host
interface qh_axi_rd_if;
  import qh_pkg::*;

  // Address
  logic                     ar_valid;
  logic                     ar_ready;
  logic [AXI_AW-1:0]        ar_addr;
  logic [AXI_LENW-1:0]      ar_len;
  logic [CLIENT_TAG_W-1:0]  ar_tag;

  // Data, never back-pressured: a client asks only with room for the whole burst
  logic                     r_valid;
  logic [AXI_DW-1:0]        r_data;
  logic [1:0]               r_resp;
  logic                     r_last;
  logic [CLIENT_TAG_W-1:0]  r_tag;

  modport client(output ar_valid, ar_addr, ar_len, ar_tag, input ar_ready, r_valid, r_data, r_resp,
                 r_last, r_tag);
  modport arbiter(input ar_valid, ar_addr, ar_len, ar_tag, output ar_ready, r_valid, r_data, r_resp,
                  r_last, r_tag);
  modport monitor(input ar_valid, ar_addr, ar_len, ar_tag, ar_ready, r_valid, r_data, r_resp, r_last,
                  r_tag);
endinterface
