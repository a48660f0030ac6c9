// Checker bound into qh_cq_wqe
module qh_cq_wqe_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            in_valid,
    input logic                            in_ready,
    input logic [CQ_W+$bits(qh_cqe_t)-1:0] in_payload,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic [CQ_W+$bits(qh_cqe_t)-1:0] out_payload,
    input logic                            ar_valid,
    input logic                            ar_ready,
    input logic [     AXI_AW+AXI_LENW+7:0] ar_payload,
    input logic                            r_valid,
    input logic                            r_last,
    input logic                            note_read,
    input logic                            note_room,
    input logic [              CONN_W-1:0] note_conn,
    input logic [              CONN_W-1:0] in_conn
);

  qh_hs_chk #(
      .WIDTH(CQ_W + $bits(qh_cqe_t))
  ) u_in_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload(in_payload)
  );

  qh_hs_chk #(
      .WIDTH(CQ_W + $bits(qh_cqe_t))
  ) u_out_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload(out_payload)
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + 8)
  ) u_ar_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload(ar_payload)
  );

  a_read_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_last);

  // The note queue is sized to qh_rel's completion queue, and a note must belong to its completion
  a_note_room :
  assert property (@(posedge clk) disable iff (!rst_n) note_read |-> note_room);

  a_note_same_conn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_ready |-> note_conn == in_conn);

endmodule

bind qh_cq_wqe qh_cq_wqe_chk u_wqe_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in.valid),
    .in_ready   (in.ready),
    .in_payload ({in.cq, in.cqe}),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_payload({out.cq, out.cqe}),
    .ar_valid   (rd.ar_valid),
    .ar_ready   (rd.ar_ready),
    .ar_payload ({rd.ar_addr, rd.ar_len, rd.ar_tag}),
    .r_valid    (rd.r_valid),
    .r_last     (rd.r_last),
    .note_read  (note_read),
    .note_room  (note_room),
    .note_conn  (note.conn),
    .in_conn    (in.cqe.conn)
);
