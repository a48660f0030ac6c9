// In-order retire table. Entries are issued into consecutive slots with a payload, marked done in
// any order by slot number, and retire from the head once their own slot and every earlier one is
// done. qh_cq, qh_cq_nq and qh_cq_wqe each keep one, sized to the writes or reads they overlap.
module qh_cq_retire #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned SLOT_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Issue into the tail slot
    input  logic              issue,
    output logic              issue_room,
    output logic [SLOT_W-1:0] issue_slot,
    input  logic [ WIDTH-1:0] issue_data,

    // Completion of one slot
    input logic              done_valid,
    input logic [SLOT_W-1:0] done_slot,

    // Head slot
    output logic              retire_valid,
    input  logic              retire_ready,
    output logic [SLOT_W-1:0] retire_slot,
    output logic [ WIDTH-1:0] retire_data
);

  logic [WIDTH-1:0] data[DEPTH];
  logic [DEPTH-1:0] done;
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic retire;

  assign issue_room = (count != COUNT_W'(DEPTH));
  assign issue_slot = tail;
  assign retire_valid = (count != '0) && done[head];
  assign retire = retire_valid && retire_ready;
  assign retire_slot = head;
  assign retire_data = data[head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done  <= '0;
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (retire) begin
        done[head] <= 1'b0;
        head <= head + 1'b1;
      end
      if (done_valid) done[done_slot] <= 1'b1;
      if (issue) tail <= tail + 1'b1;
      count <= count + COUNT_W'(issue) - COUNT_W'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) data[tail] <= issue_data;
  end

endmodule
