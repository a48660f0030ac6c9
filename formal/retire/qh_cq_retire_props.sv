// Retire order of qh_cq_retire against a shadow of what was issued, done and retired
module qh_cq_retire_props #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 4,
    localparam int unsigned SLOT_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_in,

    input logic              issue,
    input logic [ WIDTH-1:0] issue_data,
    input logic              done_valid,
    input logic [SLOT_W-1:0] done_slot,
    input logic              retire_ready,
    input logic [SLOT_W-1:0] watch
);

  logic              rst_n;
  logic              booted = 1'b0;
  logic              issue_room;
  logic [SLOT_W-1:0] issue_slot;
  logic              retire_valid;
  logic [SLOT_W-1:0] retire_slot;
  logic [ WIDTH-1:0] retire_data;
  logic              retire;

  // Reset in the first cycle, and at any later time
  always_ff @(posedge clk) booted <= 1'b1;
  assign rst_n  = booted && rst_in;
  assign retire = retire_valid && retire_ready;

  qh_cq_retire #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .issue_room  (issue_room),
      .issue_slot  (issue_slot),
      .issue_data  (issue_data),
      .done_valid  (done_valid),
      .done_slot   (done_slot),
      .retire_valid(retire_valid),
      .retire_ready(retire_ready),
      .retire_slot (retire_slot),
      .retire_data (retire_data)
  );

  // Shadow: open and done slots, the next slot to retire, and the data of one watched slot
  logic [ DEPTH-1:0] open;
  logic [ DEPTH-1:0] finished;
  logic [SLOT_W-1:0] oldest;
  logic [SLOT_W-1:0] newest;
  logic [SLOT_W-1:0] watch_q;
  logic [ WIDTH-1:0] watch_data;

  // The solver picks the watched slot once
  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (booted) assume (watch == watch_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      finished <= '0;
      oldest <= '0;
      newest <= '0;
      watch_data <= '0;
    end else begin
      if (retire) begin
        open[retire_slot] <= 1'b0;
        finished[retire_slot] <= 1'b0;
        oldest <= oldest + 1'b1;
      end
      if (done_valid) finished[done_slot] <= 1'b1;
      if (issue) begin
        open[newest] <= 1'b1;
        newest <= newest + 1'b1;
        if (newest == watch) watch_data <= issue_data;
      end
    end
  end

  // Environment: issue only with room, done once per open slot
  always_comb begin
    if (rst_n) begin
      assume (!issue || issue_room);
      assume (!done_valid || (open[done_slot] && !finished[done_slot]));
    end
  end

  // Retirement
  always_comb begin
    if (rst_n) begin
      assert (!retire || (retire_slot == oldest));
      assert (!retire || open[retire_slot]);
      assert (!retire || finished[retire_slot]);
      assert (!(retire && (retire_slot == watch)) || (retire_data == watch_data));
      assert (issue_slot == newest);
      assert (issue_room == !(&open));
      assert (retire_valid == (open[oldest] && finished[oldest]));
    end
  end

  // Internal state follows the shadow, which makes the induction short
  always_comb begin
    if (rst_n) begin
      assert (dut.head == oldest);
      assert (dut.tail == newest);
      assert (dut.done == finished);
      assert (dut.count == $countones(open));
      assert (SLOT_W'(newest - oldest) == SLOT_W'(dut.count));
      assert (!open[watch] || (dut.data[watch] == watch_data));
    end
  end

  // Open slots run from the oldest for count slots
  for (genvar s = 0; s < DEPTH; s++) begin : g_open
    always_comb begin
      if (rst_n) assert (open[s] == (($clog2(DEPTH + 1))'(SLOT_W'(s - oldest)) < dut.count));
    end
  end

endmodule
