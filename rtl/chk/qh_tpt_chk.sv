// Checker bound into qh_tpt
module qh_tpt_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                              tx_req_valid,
    input logic                                              tx_req_ready,
    input logic           [                             4:0] tx_req_access,
    input logic           [4+KEY_W+PD_W+5+ROFF_W+PLEN_W-1:0] tx_req_payload,
    input logic           [                             3:0] tx_req_tag,
    input logic                                              tx_req_check_only,
    input logic           [                   RSP_LEN_W-1:0] tx_req_long_len,
    input logic                                              tx_req_align8,
    input logic                                              tx_resp_valid,
    input logic           [                             3:0] tx_resp_tag,
    input qh_tpt_status_e                                    tx_resp_status,
    input logic           [                      AXI_AW-1:0] tx_resp_paddr,
    input logic           [                      PLEN_W-1:0] tx_resp_seg_len,
    input logic                                              rx_req_valid,
    input logic                                              rx_req_ready,
    input logic           [                             4:0] rx_req_access,
    input logic           [4+KEY_W+PD_W+5+ROFF_W+PLEN_W-1:0] rx_req_payload,
    input logic           [                             3:0] rx_req_tag,
    input logic                                              rx_req_check_only,
    input logic           [                   RSP_LEN_W-1:0] rx_req_long_len,
    input logic                                              rx_req_align8,
    input logic                                              rx_resp_valid,
    input logic           [                             3:0] rx_resp_tag,
    input qh_tpt_status_e                                    rx_resp_status,
    input logic           [                      AXI_AW-1:0] rx_resp_paddr,
    input logic           [                      PLEN_W-1:0] rx_resp_seg_len,

    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic [      AXI_AW-1:0] ar_addr,
    input logic [    AXI_LENW-1:0] ar_len,
    input logic [CLIENT_TAG_W-1:0] ar_tag,
    input logic                    r_valid,
    input logic [CLIENT_TAG_W-1:0] r_tag,
    input logic [             3:0] walk_waiting
);

  qh_hs_chk #(
      .WIDTH(4 + KEY_W + PD_W + 5 + ROFF_W + PLEN_W + RSP_LEN_W + 2)
  ) u_tx_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tx_req_valid),
      .ready  (tx_req_ready),
      .payload({tx_req_payload, tx_req_check_only, tx_req_long_len, tx_req_align8})
  );

  qh_hs_chk #(
      .WIDTH(4 + KEY_W + PD_W + 5 + ROFF_W + PLEN_W + RSP_LEN_W + 2)
  ) u_rx_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rx_req_valid),
      .ready  (rx_req_ready),
      .payload({rx_req_payload, rx_req_check_only, rx_req_long_len, rx_req_align8})
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + CLIENT_TAG_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload({ar_addr, ar_len, ar_tag})
  );

  // Requests
  a_tx_access_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) tx_req_valid |-> $onehot(tx_req_access));

  a_rx_access_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rx_req_valid |-> $onehot(rx_req_access));

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tx_req_ready && !rx_req_ready && !ar_valid);

  // Responses
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_resp_valid && rx_resp_valid));

  a_tx_fault_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_resp_valid && tx_resp_status != TPT_OK |-> tx_resp_paddr == '0 &&
                   tx_resp_seg_len == '0);

  a_rx_fault_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_resp_valid && rx_resp_status != TPT_OK |-> rx_resp_paddr == '0 &&
                   rx_resp_seg_len == '0);

  a_tx_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_resp_valid |-> 13'(tx_resp_paddr[11:0]) + tx_resp_seg_len <= 13'd4096);

  a_rx_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_resp_valid |-> 13'(rx_resp_paddr[11:0]) + rx_resp_seg_len <= 13'd4096);

  // Check-only and aligned requests, remembered per tag until answered
  logic [15:0] tx_check_only_q;
  logic [15:0] tx_align8_q;
  logic [15:0] rx_check_only_q;
  logic [15:0] rx_align8_q;

  always_ff @(posedge clk) begin
    if (tx_req_valid && tx_req_ready) begin
      tx_check_only_q[tx_req_tag] <= tx_req_check_only;
      tx_align8_q[tx_req_tag] <= tx_req_align8;
    end
    if (rx_req_valid && rx_req_ready) begin
      rx_check_only_q[rx_req_tag] <= rx_req_check_only;
      rx_align8_q[rx_req_tag] <= rx_req_align8;
    end
  end

  a_tx_check_only_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_resp_valid && tx_check_only_q[tx_resp_tag] |->
                   tx_resp_paddr == '0 && tx_resp_seg_len == '0);

  a_rx_check_only_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_resp_valid && rx_check_only_q[rx_resp_tag] |->
                   rx_resp_paddr == '0 && rx_resp_seg_len == '0);

  a_tx_align_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_resp_valid && tx_resp_status == TPT_ALIGN |-> tx_align8_q[tx_resp_tag]);

  a_rx_align_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_resp_valid && rx_resp_status == TPT_ALIGN |-> rx_align8_q[rx_resp_tag]);

  // Table reads
  a_ar_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_len == '0);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[5:0] == '0);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_valid |-> r_tag[7:2] == '0 && walk_waiting[r_tag[1:0]]);

endmodule

bind qh_tpt qh_tpt_chk u_tpt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_req_valid(tx_req.req_valid),
    .tx_req_ready(tx_req.req_ready),
    .tx_req_access(tx_req.req_access),
    .tx_req_payload({
      tx_req.req_tag,
      tx_req.req_key,
      tx_req.req_pd,
      tx_req.req_access,
      tx_req.req_offset,
      tx_req.req_len
    }),
    .tx_req_tag(tx_req.req_tag),
    .tx_req_check_only(tx_req.req_check_only),
    .tx_req_long_len(tx_req.req_long_len),
    .tx_req_align8(tx_req.req_align8),
    .tx_resp_valid(tx_req.resp_valid),
    .tx_resp_tag(tx_req.resp_tag),
    .tx_resp_status(tx_req.resp_status),
    .tx_resp_paddr(tx_req.resp_paddr),
    .tx_resp_seg_len(tx_req.resp_seg_len),
    .rx_req_valid(rx_req.req_valid),
    .rx_req_ready(rx_req.req_ready),
    .rx_req_access(rx_req.req_access),
    .rx_req_payload({
      rx_req.req_tag,
      rx_req.req_key,
      rx_req.req_pd,
      rx_req.req_access,
      rx_req.req_offset,
      rx_req.req_len
    }),
    .rx_req_tag(rx_req.req_tag),
    .rx_req_check_only(rx_req.req_check_only),
    .rx_req_long_len(rx_req.req_long_len),
    .rx_req_align8(rx_req.req_align8),
    .rx_resp_valid(rx_req.resp_valid),
    .rx_resp_tag(rx_req.resp_tag),
    .rx_resp_status(rx_req.resp_status),
    .rx_resp_paddr(rx_req.resp_paddr),
    .rx_resp_seg_len(rx_req.resp_seg_len),
    .ar_valid(rd.ar_valid),
    .ar_ready(rd.ar_ready),
    .ar_addr(rd.ar_addr),
    .ar_len(rd.ar_len),
    .ar_tag(rd.ar_tag),
    .r_valid(rd.r_valid),
    .r_tag(rd.r_tag),
    .walk_waiting(walk_waiting)
);
