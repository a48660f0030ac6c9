// qh_resp beside its copy with mutant M37 (reset value of the time counter), on shared inputs,
// at 4 entries, 4 waiters and 2 atomic slots
module qh_resp_m37_miter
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


  // Both copies power up in the same state, and reset is held in the first cycle
  logic booted = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) booted <= 1'b1;

  assign rst_n = booted && rst_in;

  qh_events_t ev_gold;
  qh_events_t ev_gate;

  // Interfaces of the gold copy
  qh_resp_if req_gold ();
  qh_rack_if rack_gold ();
  qh_rstart_if rstart_gold ();
  qh_rsp_tx_if tx_gold ();
  qh_ctx_pin_if pin_gold ();
  qh_ctx_fill_if fill_gold ();
  qh_axi_rd_if rd_gold ();
  qh_axi_wr_if wr_gold ();

  // Interfaces of the gate copy
  qh_resp_if req_gate ();
  qh_rack_if rack_gate ();
  qh_rstart_if rstart_gate ();
  qh_rsp_tx_if tx_gate ();
  qh_ctx_pin_if pin_gate ();
  qh_ctx_fill_if fill_gate ();
  qh_axi_rd_if rd_gate ();
  qh_axi_wr_if wr_gate ();

  assign req_gold.valid = req_valid;
  assign req_gold.idx = req_idx;
  assign req_gold.hdr = req_hdr;
  assign req_gold.operands = req_operands;
  assign req_gold.operands_hi = req_operands_hi;
  assign req_gold.paddr = req_paddr;
  assign req_gold.path = req_path;
  assign req_gold.sprayed = req_sprayed;
  assign req_gold.pd = req_pd;
  assign req_gold.at_epsn = req_at_epsn;
  assign rack_gold.valid = rack_valid;
  assign rack_gold.idx = rack_idx;
  assign rack_gold.cum_valid = rack_cum_valid;
  assign rack_gold.cum_psn = rack_cum_psn;
  assign rack_gold.nak_valid = rack_nak_valid;
  assign rack_gold.nak_reason = rack_nak_reason;
  assign rack_gold.nak_psn = rack_nak_psn;
  assign rstart_gold.start_valid = start_valid;
  assign rstart_gold.start_entry = start_entry;
  assign rstart_gold.placed_ready = placed_ready;
  assign tx_gold.job_ready = job_ready;
  assign tx_gold.end_valid = end_valid;
  assign tx_gold.end_entry = end_entry;
  assign tx_gold.end_failed = end_failed;
  assign tx_gold.end_psn = end_psn;
  assign tx_gold.end_retrans = end_retrans;
  assign fill_gold.fill_valid = fill_valid;
  assign fill_gold.fill_idx = fill_idx;
  assign fill_gold.fill_conn = fill_conn;
  assign fill_gold.fill_rec = fill_rec;
  assign fill_gold.gather_valid = gather_valid;
  assign fill_gold.gather_idx = gather_idx;
  assign rd_gold.ar_ready = ar_ready;
  assign rd_gold.r_valid = r_valid;
  assign rd_gold.r_data = r_data;
  assign rd_gold.r_resp = r_resp;
  assign rd_gold.r_last = r_last;
  assign rd_gold.r_tag = r_tag;
  assign wr_gold.aw_ready = aw_ready;
  assign wr_gold.w_ready = w_ready;
  assign wr_gold.b_valid = b_valid;
  assign wr_gold.b_resp = b_resp;
  assign wr_gold.b_tag = b_tag;

  assign req_gate.valid = req_valid;
  assign req_gate.idx = req_idx;
  assign req_gate.hdr = req_hdr;
  assign req_gate.operands = req_operands;
  assign req_gate.operands_hi = req_operands_hi;
  assign req_gate.paddr = req_paddr;
  assign req_gate.path = req_path;
  assign req_gate.sprayed = req_sprayed;
  assign req_gate.pd = req_pd;
  assign req_gate.at_epsn = req_at_epsn;
  assign rack_gate.valid = rack_valid;
  assign rack_gate.idx = rack_idx;
  assign rack_gate.cum_valid = rack_cum_valid;
  assign rack_gate.cum_psn = rack_cum_psn;
  assign rack_gate.nak_valid = rack_nak_valid;
  assign rack_gate.nak_reason = rack_nak_reason;
  assign rack_gate.nak_psn = rack_nak_psn;
  assign rstart_gate.start_valid = start_valid;
  assign rstart_gate.start_entry = start_entry;
  assign rstart_gate.placed_ready = placed_ready;
  assign tx_gate.job_ready = job_ready;
  assign tx_gate.end_valid = end_valid;
  assign tx_gate.end_entry = end_entry;
  assign tx_gate.end_failed = end_failed;
  assign tx_gate.end_psn = end_psn;
  assign tx_gate.end_retrans = end_retrans;
  assign fill_gate.fill_valid = fill_valid;
  assign fill_gate.fill_idx = fill_idx;
  assign fill_gate.fill_conn = fill_conn;
  assign fill_gate.fill_rec = fill_rec;
  assign fill_gate.gather_valid = gather_valid;
  assign fill_gate.gather_idx = gather_idx;
  assign rd_gate.ar_ready = ar_ready;
  assign rd_gate.r_valid = r_valid;
  assign rd_gate.r_data = r_data;
  assign rd_gate.r_resp = r_resp;
  assign rd_gate.r_last = r_last;
  assign rd_gate.r_tag = r_tag;
  assign wr_gate.aw_ready = aw_ready;
  assign wr_gate.w_ready = w_ready;
  assign wr_gate.b_valid = b_valid;
  assign wr_gate.b_resp = b_resp;
  assign wr_gate.b_tag = b_tag;

  qh_resp u_gold (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .req   (req_gold),
      .rack  (rack_gold),
      .rstart(rstart_gold),
      .tx    (tx_gold),
      .pin   (pin_gold),
      .fill  (fill_gold),
      .rd    (rd_gold),
      .wr    (wr_gold),
      .ev    (ev_gold)
  );

  qh_resp_mutant u_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .req   (req_gate),
      .rack  (rack_gate),
      .rstart(rstart_gate),
      .tx    (tx_gate),
      .pin   (pin_gate),
      .fill  (fill_gate),
      .rd    (rd_gate),
      .wr    (wr_gate),
      .ev    (ev_gate)
  );

  // Every register and memory word of the two copies but the time counter, the stamps taken from
  // it and the waiter stamps. The list is written from the netlist by state_list.py.
  logic same_state;

`ifdef LISTING
  assign same_state = 1'b1;
`else
`include "qh_resp_m37_state.svh"
`endif

  // The mutant's counter runs one behind, and so does every stamp that will be read: an entry's
  // stamp while its head is set, its resend_due while resend_later is set and a waiter's stamp
  // while the waiter is valid. Everything else in an entry matches.
  logic offsets_ok;

  always_comb begin
    offsets_ok = (u_gate.now == u_gold.now - 1'b1);
    for (int e = 0; e < RSP_ENTRIES; e++) begin
      qh_rsp_flops_t gold_rest;
      qh_rsp_flops_t gate_rest;
      gold_rest = u_gold.entries[e];
      gate_rest = u_gate.entries[e];
      gold_rest.stamp = '0;
      gold_rest.resend_due = '0;
      gate_rest.stamp = '0;
      gate_rest.resend_due = '0;
      if (gold_rest != gate_rest) offsets_ok = 1'b0;
      if (u_gold.entries[e].head && (u_gate.entries[e].stamp != u_gold.entries[e].stamp - 1'b1))
        offsets_ok = 1'b0;
      if (u_gold.entries[e].resend_later &&
          (u_gate.entries[e].resend_due != u_gold.entries[e].resend_due - 1'b1))
        offsets_ok = 1'b0;
    end
    for (int w = 0; w < RSP_WAITERS; w++) begin
      if (u_gold.u_intake.waiter_valid[w] &&
          (u_gate.u_intake.waiter_stamp[w] != u_gold.u_intake.waiter_stamp[w] - 1'b1))
        offsets_ok = 1'b0;
    end
  end

  // Every output
  logic same_outputs;

  assign same_outputs =
      (req_gold.ready == req_gate.ready) &&
      (req_gold.accepted == req_gate.accepted) &&
      (req_gold.answer_valid == req_gate.answer_valid) &&
      (req_gold.entry == req_gate.entry) &&
      (rack_gold.ready == rack_gate.ready) &&
      (rstart_gold.start_ready == rstart_gate.start_ready) &&
      (rstart_gold.placed_valid == rstart_gate.placed_valid) &&
      (rstart_gold.placed_idx == rstart_gate.placed_idx) &&
      (rstart_gold.placed_psn == rstart_gate.placed_psn) &&
      (tx_gold.job_valid == tx_gate.job_valid) &&
      (tx_gold.job == tx_gate.job) &&
      (pin_gold.valid == pin_gate.valid) &&
      (pin_gold.acquire == pin_gate.acquire) &&
      (pin_gold.is_long == pin_gate.is_long) &&
      (pin_gold.idx == pin_gate.idx) &&
      (fill_gold.gather_rsp == fill_gate.gather_rsp) &&
      (fill_gold.rsp_dirty == fill_gate.rsp_dirty) &&
      (fill_gold.rsp_dirty_idx == fill_gate.rsp_dirty_idx) &&
      (rd_gold.ar_valid == rd_gate.ar_valid) &&
      (rd_gold.ar_addr == rd_gate.ar_addr) &&
      (rd_gold.ar_len == rd_gate.ar_len) &&
      (rd_gold.ar_tag == rd_gate.ar_tag) &&
      (wr_gold.aw_valid == wr_gate.aw_valid) &&
      (wr_gold.aw_addr == wr_gate.aw_addr) &&
      (wr_gold.aw_len == wr_gate.aw_len) &&
      (wr_gold.aw_tag == wr_gate.aw_tag) &&
      (wr_gold.w_valid == wr_gate.w_valid) &&
      (wr_gold.w_data == wr_gate.w_data) &&
      (wr_gold.w_strb == wr_gate.w_strb) &&
      (wr_gold.w_last == wr_gate.w_last) &&
      (ev_gold == ev_gate);

  always_comb begin
    if (!booted) begin
      assume (same_state);
      assume (u_gold.now == u_gate.now);
      assume (u_gold.entries == u_gate.entries);
      assume (u_gold.u_intake.waiter_stamp == u_gate.u_intake.waiter_stamp);
    end else begin
      assert (same_state);
      assert (offsets_ok);
      assert (same_outputs);
    end
  end

endmodule
