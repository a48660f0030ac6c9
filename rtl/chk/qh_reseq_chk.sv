// Checker bound into qh_reseq
module qh_reseq_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fill_valid,
    input logic clr_valid,
    input logic reack_valid,
    input logic nak_valid,
    input logic mark_valid,
    input logic [5:0] side_room,
    input logic adv_push,
    input logic adv_room,
    input logic park_drop,
    input logic ack_valid,
    input logic ack_ready,
    input logic [PSN_W-1:0] ack_cum_psn,
    input logic [CONN_W-1:0] ack_conn,
    input logic cqe_valid,
    input logic cqe_ready,
    input qh_cqe_t cqe_entry
);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> side_room[0]);

  a_clear_room :
  assert property (@(posedge clk) disable iff (!rst_n) clr_valid |-> side_room[1]);

  a_reack_room :
  assert property (@(posedge clk) disable iff (!rst_n) reack_valid |-> side_room[2]);

  a_nak_room :
  assert property (@(posedge clk) disable iff (!rst_n) nak_valid |-> side_room[3]);

  a_mark_room :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> side_room[4]);

  a_advance_room :
  assert property (@(posedge clk) disable iff (!rst_n) adv_push |-> adv_room);

  // The record pool is sized for the notification traffic the tests run
  a_record_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !park_drop);

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid && !ack_ready |=> ack_valid && $stable(ack_cum_psn) && $stable(ack_conn));

  a_cqe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_valid && !cqe_ready |=> cqe_valid && $stable(cqe_entry));

endmodule

bind qh_reseq qh_reseq_chk u_reseq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fill_valid (fill.fill_valid),
    .clr_valid  (chk.clr_valid),
    .reack_valid(chk.reack_valid),
    .nak_valid  (chk.nak_valid),
    .mark_valid (chk.mark_valid),
    .side_room  (side_room),
    .adv_push   (adv_push),
    .adv_room   (adv_room),
    .park_drop  (park_drop),
    .ack_valid  (ackreq.valid),
    .ack_ready  (ackreq.ready),
    .ack_cum_psn(ackreq.cum_psn),
    .ack_conn   (ackreq.conn),
    .cqe_valid  (cqe.valid),
    .cqe_ready  (cqe.ready),
    .cqe_entry  (cqe.cqe)
);
