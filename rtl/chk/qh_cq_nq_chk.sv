// Checker bound into every qh_cq_nq
module qh_cq_nq_chk
  import qh_pkg::*;
#(
    parameter  int unsigned N_FLIGHT = 8,
    localparam int unsigned FLIGHT_W = $clog2(N_FLIGHT)
) (
    input logic clk,
    input logic rst_n,

    input logic                            notify_valid,
    input logic                            notify_ready,
    input logic [           CQ_W+NQ_W-1:0] notify_payload,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic [AXI_AW-6+3+FLIGHT_W+63:0] out_payload,

    input logic a_issue,
    input logic a_full,

    input logic             fire,
    input logic             r_fire,
    input logic             s_fire,
    input logic [ NQ_W-1:0] fire_nq,
    input logic [N_NQS-1:0] queued,
    input logic [N_NQS-1:0] armed
);

  // A notification is dropped only when qh_cq cannot take it
  a_notify_taken :
  assert property (@(posedge clk) disable iff (!rst_n) notify_valid |-> notify_ready);

  qh_hs_chk #(
      .WIDTH(AXI_AW - 6 + 3 + FLIGHT_W + 64)
  ) u_out_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload(out_payload)
  );

  a_issue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) a_issue |-> !a_full);

  // One NQ queued per cycle and each NQ at most once, so the interrupt queue never overflows
  a_one_fire :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_fire && s_fire));

  a_fire_armed :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> armed[fire_nq] && !queued[fire_nq]);

  a_fire_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> queued[$past(fire_nq)]);

endmodule

bind qh_cq_nq qh_cq_nq_chk #(
    .N_FLIGHT(N_FLIGHT)
) u_cq_nq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .notify_valid  (notify_valid),
    .notify_ready  (notify_ready),
    .notify_payload({notify_cq, notify_nq}),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_payload   ({out_line, out_lane, out_tag, out_nqe}),
    .a_issue       (a_issue),
    .a_full        (a_full),
    .fire          (fire),
    .r_fire        (r_fire),
    .s_fire        (s_fire),
    .fire_nq       (fire_nq),
    .queued        (queued),
    .armed         (armed)
);
