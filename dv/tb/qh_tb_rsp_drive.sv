// Response job driver, bound into every node of the top-level testbench. A test that queues jobs
// here has them forced onto the job input of qh_tx in place of those of qh_resp, and every end
// report of qh_tx is logged.
package qh_tb_rsp_pkg;
  import qh_pkg::*;

  typedef struct {
    int unsigned            node;
    longint unsigned        cycle;
    logic [RSP_ENTRY_W-1:0] entry;
    logic                   failed;
  } qh_rsp_end_t;

  // Jobs to hand to qh_tx, per node, and the ends it reported
  qh_rsp_job_t jobs[4][$];
  qh_rsp_end_t ends[$];
  int unsigned taken[4];
  bit enable;

  // Cache entry of each connection, as its last work item named it
  int idx_of[4][int];

  // Refused starts taken as fence refusals, and work items moved into the fence buffer
  bit fence_refuse[4];
  int unsigned fence_pushes[4];
endpackage

module qh_tb_rsp_drive
  import qh_pkg::*;
  import qh_tb_rsp_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic                   clk,
    input logic                   work_valid,
    input logic                   work_ready,
    input logic [     CONN_W-1:0] work_conn,
    input logic [  CTX_IDX_W-1:0] work_idx,
    input logic                   fence_push,
    input logic                   job_ready,
    input logic                   end_valid,
    input logic [RSP_ENTRY_W-1:0] end_entry,
    input logic                   end_failed
);

  logic job_valid;
  qh_rsp_job_t job;

  initial begin
    job_valid = 1'b0;
    job = '0;
  end

  always @(posedge clk) begin
    if (work_valid && work_ready) idx_of[NODE][int'(work_conn)] = int'(work_idx);
    if (job_valid && job_ready) taken[NODE]++;
    if (fence_push) fence_pushes[NODE]++;
    if (!job_valid || job_ready) begin
      if (enable && (jobs[NODE].size() != 0)) begin
        job <= jobs[NODE].pop_front();
        job_valid <= 1'b1;
      end else begin
        job_valid <= 1'b0;
      end
    end
    if (end_valid) begin
      qh_rsp_end_t e;
      e.node   = NODE;
      e.cycle  = qh_model_pkg::cycle;
      e.entry  = end_entry;
      e.failed = end_failed;
      ends.push_back(e);
    end
  end

  // Only a test that queues jobs here takes the input over from qh_resp
  initial begin
    wait (enable);
    force u_dut.rsp_tx.job_valid = job_valid;
    force u_dut.rsp_tx.job = job;
  end

  // A test can have every refused message start of a node taken as a fence refusal
  initial begin
    wait (fence_refuse[NODE]);
    force u_dut.rel_tx.msg_resp_fence = 1'b1;
  end

endmodule

bind qh_tb_node qh_tb_rsp_drive #(
    .NODE(NODE)
) u_rsp_drive (
    .clk       (clk),
    .work_valid(u_dut.work.valid),
    .work_ready(u_dut.work.ready),
    .work_conn (u_dut.work.item.conn),
    .work_idx  (u_dut.work.item.idx),
    .fence_push(u_dut.u_tx.u_seg.fence_push),
    .job_ready (u_dut.rsp_tx.job_ready),
    .end_valid (u_dut.rsp_tx.end_valid),
    .end_entry (u_dut.rsp_tx.end_entry),
    .end_failed(u_dut.rsp_tx.end_failed)
);
