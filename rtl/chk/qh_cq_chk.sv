// Checker bound into every qh_cq
module qh_cq_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            rel_valid,
    input logic                            rel_ready,
    input logic [CQ_W+$bits(qh_cqe_t)-1:0] rel_payload,
    input logic                            reseq_valid,
    input logic                            reseq_ready,
    input logic [CQ_W+$bits(qh_cqe_t)-1:0] reseq_payload,

    input logic                aw_valid,
    input logic [         5:0] aw_offset,
    input logic [AXI_LENW-1:0] aw_len,

    input logic a_issue,
    input logic a_full,
    input logic b_stage_valid,
    input logic b_stage_ready,

    input logic               irq_valid,
    input logic               irq_ready,
    input logic [AXI_AW+31:0] irq_payload,
    input logic               w_valid,
    input logic [ AXI_SW-1:0] w_strb
);

  // Producers hold an entry until it is taken
  qh_hs_chk #(
      .WIDTH(CQ_W + $bits(qh_cqe_t))
  ) u_rel_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rel_valid),
      .ready  (rel_ready),
      .payload(rel_payload)
  );

  qh_hs_chk #(
      .WIDTH(CQ_W + $bits(qh_cqe_t))
  ) u_reseq_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (reseq_valid),
      .ready  (reseq_ready),
      .payload(reseq_payload)
  );

  // Both producers are never taken in one cycle
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(rel_valid && rel_ready && reseq_valid && reseq_ready));

  // Writes are single 64-byte beats
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid |-> aw_len == '0 && aw_offset == '0);

  a_issue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) a_issue |-> !a_full);

  a_stage_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_stage_valid && !b_stage_ready |=> b_stage_valid);

  // Interrupt requests are held until the writer takes them
  qh_hs_chk #(
      .WIDTH(AXI_AW + 32)
  ) u_irq_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (irq_valid),
      .ready  (irq_ready),
      .payload(irq_payload)
  );

  // A beat carries one 32-byte completion entry or one 8-byte notification entry
  a_entry_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> $countones(
      w_strb
  ) inside {8, 32});

endmodule

bind qh_cq qh_cq_chk u_cq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rel_valid    (cqe_send.valid),
    .rel_ready    (cqe_send.ready),
    .rel_payload  ({cqe_send.cq, cqe_send.cqe}),
    .reseq_valid  (cqe_reseq.valid),
    .reseq_ready  (cqe_reseq.ready),
    .reseq_payload({cqe_reseq.cq, cqe_reseq.cqe}),
    .aw_valid     (wr.aw_valid),
    .aw_offset    (wr.aw_addr[5:0]),
    .aw_len       (wr.aw_len),
    .a_issue      (a_issue),
    .a_full       (a_full),
    .b_stage_valid(b_valid),
    .b_stage_ready(b_ready),
    .irq_valid    (irq.valid),
    .irq_ready    (irq.ready),
    .irq_payload  ({irq.addr, irq.data}),
    .w_valid      (wr.w_valid),
    .w_strb       (wr.w_strb)
);
