// Event trace of the sends of every node with +ring_account, one line per event
module qh_tb_ring_account
  import qh_pkg::*;
  import qh_tx_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic              db_go,
    input logic [CONN_W-1:0] db_conn,

    input logic                 work_go,
    input logic [   CONN_W-1:0] work_conn,
    input logic [WQE_IDX_W-1:0] work_wqe,

    input logic                 msg_go,
    input logic [   CONN_W-1:0] msg_conn,
    input logic [WQE_IDX_W-1:0] msg_wqe,
    input logic                 msg_resp_valid,
    input logic                 msg_resp_ok,

    input logic                 adm_go,
    input logic [CTX_IDX_W-1:0] adm_idx,
    input logic [    PSN_W-1:0] adm_psn,
    input logic                 adm_resp_valid,
    input logic                 adm_resp_ok,

    input logic       [SLOTS-1:0][2:0] slot_state,
    input qh_tx_pkt_t                  pkt_table [SLOTS],

    input logic              block_valid,
    input logic [CONN_W-1:0] block_conn,
    input logic              unblock_valid,
    input logic [CONN_W-1:0] unblock_conn,

    input logic              ack_go,
    input logic [CONN_W-1:0] ack_conn,
    input logic [ PSN_W-1:0] ack_psn,

    input logic                 cqe_go,
    input logic [   CONN_W-1:0] cqe_conn,
    input logic [WQE_IDX_W-1:0] cqe_wqe,

    input logic                 plc_go,
    input logic                 plc_send,
    input logic [CTX_IDX_W-1:0] plc_idx,
    input logic [    PSN_W-1:0] plc_psn,

    input logic alloc_valid,
    input logic alloc_wait,
    input logic alloc_take,
    input logic alloc_ok,

    input logic                 placed_go,
    input logic [CTX_IDX_W-1:0] placed_idx,
    input logic [    PSN_W-1:0] placed_psn,

    input logic [N_LINKS-1:0] rx_sop,
    input logic               lookup_go,
    input logic [ CONN_W-1:0] lookup_conn,
    input logic               check_go,
    input logic [  PSN_W-1:0] check_psn,
    input logic               check_resp,

    input logic              ackreq_go,
    input logic [CONN_W-1:0] ackreq_conn,
    input logic [ PSN_W-1:0] ackreq_psn
);

  bit enabled;
  longint unsigned now;
  int last_state[SLOTS];

  initial begin
    enabled = $test$plusargs("ring_account");
    now = 0;
    for (int i = 0; i < SLOTS; i++) last_state[i] = 0;
  end

  always @(posedge clk) begin
    now++;
    if (enabled && rst_n) begin
      if (db_go) $display("RA %0d %0d db %0d", now, NODE, db_conn);
      if (work_go) $display("RA %0d %0d work %0d %0d", now, NODE, work_conn, work_wqe);
      if (msg_go) $display("RA %0d %0d msg %0d %0d", now, NODE, msg_conn, msg_wqe);
      if (msg_resp_valid) $display("RA %0d %0d msgresp %0d", now, NODE, msg_resp_ok);
      if (adm_go) $display("RA %0d %0d adm %0d %0d", now, NODE, adm_idx, adm_psn);
      if (adm_resp_valid) $display("RA %0d %0d admresp %0d", now, NODE, adm_resp_ok);
      for (int i = 0; i < SLOTS; i++) begin
        if (int'(slot_state[i]) != last_state[i])
          $display(
              "RA %0d %0d slot%0d %0d %0d %0d",
              now,
              NODE,
              int'(slot_state[i]),
              i,
              pkt_table[i].conn,
              pkt_table[i].psn
          );
        last_state[i] = int'(slot_state[i]);
      end
      if (block_valid) $display("RA %0d %0d block %0d", now, NODE, block_conn);
      if (unblock_valid) $display("RA %0d %0d unblock %0d", now, NODE, unblock_conn);
      if (ack_go) $display("RA %0d %0d ack %0d %0d", now, NODE, ack_conn, ack_psn);
      if (cqe_go) $display("RA %0d %0d cqe %0d %0d", now, NODE, cqe_conn, cqe_wqe);
      if (plc_go && plc_send) $display("RA %0d %0d plc %0d %0d", now, NODE, plc_idx, plc_psn);
      if (alloc_valid && alloc_wait) $display("RA %0d %0d allocwait", now, NODE);
      if (alloc_valid && alloc_take) $display("RA %0d %0d take %0d", now, NODE, alloc_ok);
      if (placed_go) $display("RA %0d %0d placed %0d %0d", now, NODE, placed_idx, placed_psn);
      for (int l = 0; l < N_LINKS; l++)
      if (rx_sop[l]) $display("RA %0d %0d rxsop %0d", now, NODE, l);
      if (lookup_go) $display("RA %0d %0d lookup %0d", now, NODE, lookup_conn);
      if (check_go) $display("RA %0d %0d check %0d", now, NODE, check_psn);
      if (check_resp) $display("RA %0d %0d checkresp", now, NODE);
      if (ackreq_go) $display("RA %0d %0d ackreq %0d %0d", now, NODE, ackreq_conn, ackreq_psn);
    end
  end

endmodule

bind qh_tb_node qh_tb_ring_account #(
    .NODE(NODE)
) u_ring_account (
    .clk           (clk),
    .rst_n         (rst_n),
    .db_go         (u_dut.db.valid && u_dut.db.ready),
    .db_conn       (u_dut.db.conn),
    .work_go       (u_dut.work.valid && u_dut.work.ready),
    .work_conn     (u_dut.work.item.conn),
    .work_wqe      (u_dut.work.item.wqe_index),
    .msg_go        (u_dut.rel_tx.msg_valid && u_dut.rel_tx.msg_ready),
    .msg_conn      (u_dut.rel_tx.msg_conn),
    .msg_wqe       (u_dut.rel_tx.msg_wqe_index),
    .msg_resp_valid(u_dut.rel_tx.msg_resp_valid),
    .msg_resp_ok   (u_dut.rel_tx.msg_resp_ok),
    .adm_go        (u_dut.rel_tx.adm_valid && u_dut.rel_tx.adm_ready),
    .adm_idx       (u_dut.rel_tx.adm_idx),
    .adm_psn       (u_dut.rel_tx.adm_psn),
    .adm_resp_valid(u_dut.rel_tx.adm_resp_valid),
    .adm_resp_ok   (u_dut.rel_tx.adm_resp_ok),
    .slot_state    (u_dut.u_tx.u_slots.state),
    .pkt_table     (u_dut.u_tx.pkt_table),
    .block_valid   (u_dut.sq_rel.block_valid),
    .block_conn    (u_dut.sq_rel.block_conn),
    .unblock_valid (u_dut.sq_rel.unblock_valid),
    .unblock_conn  (u_dut.sq_rel.unblock_conn),
    .ack_go        (u_dut.ack.valid && u_dut.ack.ready),
    .ack_conn      (u_dut.ack.conn),
    .ack_psn       (u_dut.ack.cum_psn),
    .cqe_go        (u_dut.cqe_rel.valid && u_dut.cqe_rel.ready),
    .cqe_conn      (u_dut.cqe_rel.cqe.conn),
    .cqe_wqe       (u_dut.cqe_rel.cqe.wqe_index),
    .plc_go        (u_dut.plc.valid && u_dut.plc.ready),
    .plc_send      (u_dut.plc.cmd.send),
    .plc_idx       (u_dut.plc.cmd.idx),
    .plc_psn       (u_dut.plc.cmd.psn),
    .alloc_valid   (u_dut.u_place.dcmd_valid && u_dut.u_place.dcmd.send),
    .alloc_wait    (u_dut.u_place.alloc_wait),
    .alloc_take    (u_dut.u_place.alloc_take),
    .alloc_ok      (u_dut.u_place.alloc_ok),
    .placed_go     (u_dut.placed.valid && u_dut.placed.ready),
    .placed_idx    (u_dut.placed.idx),
    .placed_psn    (u_dut.placed.psn),
    .rx_sop        (u_dut.rxs.valid & u_dut.rxs.sop),
    .lookup_go     (u_dut.lk_rx.req_valid && u_dut.lk_rx.req_ready),
    .lookup_conn   (u_dut.lk_rx.req_conn),
    .check_go      (u_dut.chk.chk_valid && u_dut.chk.chk_ready),
    .check_psn     (u_dut.chk.chk_psn),
    .check_resp    (u_dut.chk.chk_resp_valid),
    .ackreq_go     (u_dut.ackreq.valid && u_dut.ackreq.ready),
    .ackreq_conn   (u_dut.ackreq.conn),
    .ackreq_psn    (u_dut.ackreq.cum_psn)
);
