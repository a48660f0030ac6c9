// Fence buffer of the intake. Work items whose message start was refused for a fence wait here in
// work order, with every later item of their connections, so that the message entries stay free
// for other connections. Only the oldest item is retried, by lending it to a message entry for one
// start request, 32 cycles after it arrived or after its last refusal.
module qh_tx_fence
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       push_valid,
    input qh_tx_msg_t push_item,

    // The oldest item is lent out for a start, then either taken or refused again
    output logic       probe_due,
    input  logic       probe,
    input  logic       pop,
    input  logic       retry,
    output qh_tx_msg_t head_item,

    output logic                                  full,
    output logic [FENCE_DEPTH-1:0]                held_valid,
    output logic [FENCE_DEPTH-1:0][CTX_IDX_W-1:0] held_idx,
    output logic [      FENCE_W:0]                count
);

  localparam int unsigned GAP_W = $clog2(RETRY_GAP + 1);

  qh_tx_msg_t item[FENCE_DEPTH];
  logic [FENCE_W-1:0] head;
  logic [FENCE_W-1:0] tail;
  logic [GAP_W-1:0] gap;
  logic probing;

  assign full = (count == (FENCE_W + 1)'(FENCE_DEPTH));
  assign head_item = item[head];
  assign probe_due = (count != '0) && (gap == '0) && !probing;

  always_comb begin
    for (int k = 0; k < FENCE_DEPTH; k++) begin
      held_valid[k] = (FENCE_W + 1)'(FENCE_W'(k - 32'(head))) < count;
      held_idx[k]   = item[k].idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      gap <= '0;
      probing <= 1'b0;
    end else begin
      if (push_valid) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;
      count <= count + (FENCE_W + 1)'(push_valid) - (FENCE_W + 1)'(pop);

      if (probe) probing <= 1'b1;
      else if (pop || retry) probing <= 1'b0;

      if (retry || (push_valid && (count == (FENCE_W + 1)'(pop)))) gap <= GAP_W'(RETRY_GAP);
      else if (gap != '0) gap <= gap - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) item[tail] <= push_item;
  end

endmodule
