// Write channel between one AXI client and the arbiter in qh_host
interface qh_axi_wr_if;
  import qh_pkg::*;

  // Address: a client raises aw_valid only when it can supply every beat of the burst back to back
  logic                     aw_valid;
  logic                     aw_ready;
  logic [AXI_AW-1:0]        aw_addr;
  logic [AXI_LENW-1:0]      aw_len;
  logic [CLIENT_TAG_W-1:0]  aw_tag;

  // Data, in address-grant order; w_valid stays high while w_ready is low
  logic                     w_valid;
  logic                     w_ready;
  logic [AXI_DW-1:0]        w_data;
  logic [AXI_SW-1:0]        w_strb;
  logic                     w_last;

  // Response, never back-pressured
  logic                     b_valid;
  logic [1:0]               b_resp;
  logic [CLIENT_TAG_W-1:0]  b_tag;

  modport client(output aw_valid, aw_addr, aw_len, aw_tag, w_valid, w_data, w_strb, w_last,
                 input aw_ready, w_ready, b_valid, b_resp, b_tag);
  modport arbiter(input aw_valid, aw_addr, aw_len, aw_tag, w_valid, w_data, w_strb, w_last,
                  output aw_ready, w_ready, b_valid, b_resp, b_tag);
  modport monitor(input aw_valid, aw_addr, aw_len, aw_tag, w_valid, w_data, w_strb, w_last, aw_ready,
                  w_ready, b_valid, b_resp, b_tag);
endinterface
