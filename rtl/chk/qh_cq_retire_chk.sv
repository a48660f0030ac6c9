// Checker bound into every qh_cq_retire
module qh_cq_retire_chk #(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned SLOT_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               issue,
    input logic               done_valid,
    input logic [ SLOT_W-1:0] done_slot,
    input logic               retire_valid,
    input logic               retire_ready,
    input logic [  DEPTH-1:0] done,
    input logic [ SLOT_W-1:0] head,
    input logic [ SLOT_W-1:0] tail,
    input logic [COUNT_W-1:0] count
);

  logic [SLOT_W-1:0] done_age;

  assign done_age = done_slot - head;

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_issue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> count != COUNT_W'(DEPTH));

  a_tail_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) SLOT_W'(tail - head) == SLOT_W'(count));

  // A slot is done once, and only while it is open
  a_done_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid |-> COUNT_W'(done_age) < count && !done[done_slot]);

  a_free_slots_clear :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> done == '0);

  // The head stays ready until it is taken
  a_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_valid && !retire_ready |=> retire_valid);

endmodule

bind qh_cq_retire qh_cq_retire_chk #(
    .DEPTH(DEPTH)
) u_retire_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue       (issue),
    .done_valid  (done_valid),
    .done_slot   (done_slot),
    .retire_valid(retire_valid),
    .retire_ready(retire_ready),
    .done        (done),
    .head        (head),
    .tail        (tail),
    .count       (count)
);
