// Checker bound into qh_rx_capture
module qh_rx_capture_chk
  import qh_pkg::*;
#(
    parameter  int unsigned SLOTS = 4,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned USE_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [       N_VCS-1:0][PTR_W-1:0] head_ptr,
    input logic [       N_VCS-1:0][PTR_W-1:0] wait_ptr,
    input logic [       N_VCS-1:0][CNT_W-1:0] count,
    input logic [       N_VCS-1:0][CNT_W-1:0] settled,
    input logic [       N_VCS-1:0][CNT_W-1:0] older,
    input logic                               regroup,
    input logic [       N_VCS-1:0][USE_W-1:0] slot_used,
    input logic [       N_VCS-1:0]            waiting_ready,
    input logic [       N_VCS-1:0]            pop,
    input logic [       N_VCS-1:0]            head_valid,
    input logic [       N_VCS-1:0]            head_slotted,
    input logic                               push_slotted,
    input logic                               fetch_go,
    input logic [             1:0]            fetch_state,
    input logic                               fetch_valid,
    input logic                               fetch_take,
    input logic [RXBUF_ADDR_W-1:0]            fetch_addr,
    input logic                               fetch_data_valid,
    input logic                               late_valid
);

  // Neither VC can hold every slot, so the other one always gets one back
  for (genvar v = 0; v < N_VCS; v++) begin : g_vc
    a_slot_kept :
    assert property (@(posedge clk) disable iff (!rst_n) slot_used[v] < USE_W'(SLOTS));

    // Waiting frames lie between the head and the tail
    a_wait_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
                     settled[v] <= count[v] &&
                     PTR_W'(wait_ptr[v] - head_ptr[v]) == PTR_W'(settled[v]));

    a_wait_not_slotted :
    assert property (@(posedge clk) disable iff (!rst_n) !waiting_ready[v]);

    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n) pop[v] |-> head_valid[v]);

    // Frames queued before a regrouping are the oldest of the queue
    a_older_inside :
    assert property (@(posedge clk) disable iff (!rst_n) older[v] <= count[v]);
  end

  a_one_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_slotted && fetch_go));

  // Read-back handshake
  a_fetch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_valid && !fetch_take |=> fetch_valid && $stable(
      fetch_addr
  ));

  a_fetch_take :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> fetch_valid);

  a_fetch_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_data_valid |-> fetch_state == 2'd2);

  a_fetch_answered :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> ##[1:4] late_valid);

  // Read-backs and regroupings that found frames queued, printed with +cover
  int unsigned fetches = 0;
  int unsigned held_regroups = 0;

  always_ff @(posedge clk) begin
    if (rst_n && fetch_take) fetches <= fetches + 1;
    if (rst_n && regroup && (count != '0)) held_regroups <= held_regroups + 1;
  end

  final begin
    if ($test$plusargs("cover")) begin
      $display("%m: %0d header read-backs, %0d regroupings with frames queued", fetches,
               held_regroups);
    end
  end

endmodule

bind qh_rx_capture qh_rx_capture_chk #(
    .SLOTS(SLOTS),
    .DEPTH(DEPTH)
) u_capture_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .head_ptr        (head_ptr),
    .wait_ptr        (wait_ptr),
    .count           (count),
    .settled         (settled),
    .older           (older),
    .regroup         (regroup),
    .slot_used       (slot_used),
    .waiting_ready   (waiting_ready),
    .pop             (pop),
    .head_valid      (head_valid),
    .head_slotted    (head_slotted),
    .push_slotted    (push_slotted),
    .fetch_go        (fetch_go),
    .fetch_state     (fetch_state),
    .fetch_valid     (fetch_valid),
    .fetch_take      (fetch_take),
    .fetch_addr      (fetch_addr),
    .fetch_data_valid(fetch_data_valid),
    .late_valid      (late_valid)
);
