// Formal top of qh_resp. Every input of the responder comes from a free input of this module, so
// that the design and the assumptions in qh_resp_props see the same value of each.
module qh_resp_formal
  import qh_pkg::*;
(
    input logic    clk,
    input logic    rst_in,
    input qh_cfg_t cfg,

    input logic                   req_valid,
    input logic [  CTX_IDX_W-1:0] req_idx,
    input qh_hdr_t                req_hdr,
    input logic [          127:0] req_operands,
    input logic [          127:0] req_operands_hi,
    input logic [     AXI_AW-1:0] req_paddr,
    input logic [     PATH_W-1:0] req_path,
    input logic                   req_sprayed,
    input logic [       PD_W-1:0] req_pd,
    input logic                   req_at_epsn,

    input logic                 rack_valid,
    input logic [CTX_IDX_W-1:0] rack_idx,
    input logic                 rack_cum_valid,
    input logic [    PSN_W-1:0] rack_cum_psn,
    input logic                 rack_nak_valid,
    input qh_nak_e              rack_nak_reason,
    input logic [    PSN_W-1:0] rack_nak_psn,

    input logic                   start_valid,
    input logic [RSP_ENTRY_W-1:0] start_entry,
    input logic                   placed_ready,

    input logic                   job_ready,
    input logic                   end_valid,
    input logic [RSP_ENTRY_W-1:0] end_entry,
    input logic                   end_failed,
    input logic [      PSN_W-1:0] end_psn,
    input logic                   end_retrans,

    input logic                 fill_valid,
    input logic [CTX_IDX_W-1:0] fill_idx,
    input logic [   CONN_W-1:0] fill_conn,
    input qh_ctx_rec_t          fill_rec,
    input logic                 gather_valid,
    input logic [CTX_IDX_W-1:0] gather_idx,

    input logic                    ar_ready,
    input logic                    r_valid,
    input logic [      AXI_DW-1:0] r_data,
    input logic [             1:0] r_resp,
    input logic                    r_last,
    input logic [CLIENT_TAG_W-1:0] r_tag,
    input logic                    aw_ready,
    input logic                    w_ready,
    input logic                    b_valid,
    input logic [             1:0] b_resp,
    input logic [CLIENT_TAG_W-1:0] b_tag
);

  logic rst_n;
  logic booted = 1'b0;
  qh_events_t ev;

  always_ff @(posedge clk) booted <= 1'b1;
  assign rst_n = booted && rst_in;

  // Configuration registers do not change while the responder runs
  qh_cfg_t cfg_q;

  always_ff @(posedge clk) cfg_q <= cfg;

  always_comb begin
    if (booted) assume (cfg == cfg_q);
  end

  qh_resp_if req ();
  qh_rack_if rack ();
  qh_rstart_if rstart ();
  qh_rsp_tx_if tx ();
  qh_ctx_pin_if pin ();
  qh_ctx_fill_if fill ();
  qh_axi_rd_if rd ();
  qh_axi_wr_if wr ();

  // Inputs
  assign req.valid = req_valid;
  assign req.idx = req_idx;
  assign req.hdr = req_hdr;
  assign req.operands = req_operands;
  assign req.operands_hi = req_operands_hi;
  assign req.paddr = req_paddr;
  assign req.path = req_path;
  assign req.sprayed = req_sprayed;
  assign req.pd = req_pd;
  assign req.at_epsn = req_at_epsn;

  assign rack.valid = rack_valid;
  assign rack.idx = rack_idx;
  assign rack.cum_valid = rack_cum_valid;
  assign rack.cum_psn = rack_cum_psn;
  assign rack.nak_valid = rack_nak_valid;
  assign rack.nak_reason = rack_nak_reason;
  assign rack.nak_psn = rack_nak_psn;

  assign rstart.start_valid = start_valid;
  assign rstart.start_entry = start_entry;
  assign rstart.placed_ready = placed_ready;

  assign tx.job_ready = job_ready;
  assign tx.end_valid = end_valid;
  assign tx.end_entry = end_entry;
  assign tx.end_failed = end_failed;
  assign tx.end_psn = end_psn;
  assign tx.end_retrans = end_retrans;

  assign fill.fill_valid = fill_valid;
  assign fill.fill_idx = fill_idx;
  assign fill.fill_conn = fill_conn;
  assign fill.fill_rec = fill_rec;
  assign fill.gather_valid = gather_valid;
  assign fill.gather_idx = gather_idx;

  assign rd.ar_ready = ar_ready;
  assign rd.r_valid = r_valid;
  assign rd.r_data = r_data;
  assign rd.r_resp = r_resp;
  assign rd.r_last = r_last;
  assign rd.r_tag = r_tag;
  assign wr.aw_ready = aw_ready;
  assign wr.w_ready = w_ready;
  assign wr.b_valid = b_valid;
  assign wr.b_resp = b_resp;
  assign wr.b_tag = b_tag;

  qh_resp dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .req   (req),
      .rack  (rack),
      .rstart(rstart),
      .tx    (tx),
      .pin   (pin),
      .fill  (fill),
      .rd    (rd),
      .wr    (wr),
      .ev    (ev)
  );

endmodule
