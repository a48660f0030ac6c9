// Inline send latency probe, bound into every node of the top-level testbench
package qh_tb_inline_pkg;
  import qh_pkg::*;

  typedef struct {
    int unsigned     node;
    longint unsigned doorbell;
    longint unsigned first_flit;
    int unsigned     link;
    bit              plain;
    bit [FLIT_W-1:0] flits[$];
  } qh_inline_sample_t;

  // Closed samples, oldest first
  qh_inline_sample_t samples[$];

  // Stage trace of the next doorbell, printed with +inline_trace
  bit trace;
endpackage

module qh_tb_inline_probe
  import qh_pkg::*;
  import qh_tb_inline_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,

    input logic               wvalid,
    input logic               wready,
    input logic [AXIL_AW-1:0] awaddr,

    input logic db_valid,
    input logic db_ready,
    input logic db_inline,
    input logic lk_req,
    input logic lk_resp,
    input logic sq_ar,
    input logic sq_r,
    input logic work_valid,
    input logic work_ready,
    input logic msg_valid,
    input logic msg_ready,
    input logic msg_resp,
    input logic adm_valid,
    input logic adm_ready,
    input logic adm_resp,
    input logic tx_ar,
    input logic tx_r,
    input logic inl_rd,
    input logic path_req,
    input logic path_gnt,
    input logic chain_valid,
    input logic chain_ready,
    input logic chain_resp,
    input logic [N_PATHS-1:0] stream_valid,
    input logic [N_PATHS-1:0] stream_sop,

    input logic [N_LINKS-1:0]             link_valid,
    input logic [N_LINKS-1:0]             link_ready,
    input logic [N_LINKS-1:0]             link_sop,
    input logic [N_LINKS-1:0]             link_eop,
    input logic [N_LINKS-1:0]             link_ctrl,
    input logic [N_LINKS-1:0]             link_vc,
    input logic [N_LINKS-1:0][FLIT_W-1:0] link_data
);

  localparam int unsigned STAGES = 24;

  longint unsigned cycle;
  bit open;
  bit capturing;
  qh_inline_sample_t current;
  longint unsigned seen[STAGES];
  string stage_name[STAGES];
  logic [STAGES-1:0] hit;

  initial begin
    cycle = 0;
    open = 0;
    capturing = 0;
    trace = $test$plusargs("inline_trace");
    stage_name = '{
        "doorbell FIFO out (db.valid)",
        "doorbell taken by qh_sq",
        "db.is_inline at qh_sq",
        "context lookup request",
        "context lookup answer",
        "descriptor read address (qh_sq)",
        "descriptor read data (qh_sq)",
        "work item valid",
        "work item taken by qh_tx",
        "message start request",
        "message start taken",
        "message start answer",
        "admission request",
        "admission taken",
        "admission answer",
        "payload read address (qh_tx)",
        "payload read data (qh_tx)",
        "inline window read",
        "path request",
        "path grant",
        "chain request",
        "chain taken",
        "chain answer",
        "frame start on a path stream"
    };
  end

  always_comb begin
    hit = '0;
    hit[0] = db_valid;
    hit[1] = db_valid && db_ready;
    hit[2] = db_valid && db_ready && db_inline;
    hit[3] = lk_req;
    hit[4] = lk_resp;
    hit[5] = sq_ar;
    hit[6] = sq_r;
    hit[7] = work_valid;
    hit[8] = work_valid && work_ready;
    hit[9] = msg_valid;
    hit[10] = msg_valid && msg_ready;
    hit[11] = msg_resp;
    hit[12] = adm_valid;
    hit[13] = adm_valid && adm_ready;
    hit[14] = adm_resp;
    hit[15] = tx_ar;
    hit[16] = tx_r;
    hit[17] = inl_rd;
    hit[18] = path_req;
    hit[19] = path_req && path_gnt;
    hit[20] = chain_valid;
    hit[21] = chain_valid && chain_ready;
    hit[22] = chain_resp;
    hit[23] = |(stream_valid & stream_sop);
  end

  always @(posedge clk) begin
    logic is_db;
    logic is_plain;
    cycle <= cycle + 1;
    is_plain = (awaddr == REG_DOORBELL);
    is_db = is_plain || ((awaddr >= REG_INLINE_BASE) &&
        (awaddr < REG_INLINE_BASE + AXIL_AW'(N_INLINE * INLINE_STRIDE)) &&
        (awaddr[6:0] == 7'(INLINE_DB_OFF)));

    // Stage trace of one doorbell at a time
    if (open) begin
      for (int s = 0; s < STAGES; s++) begin
        if (hit[s] && seen[s] == 0) seen[s] = cycle - current.doorbell;
      end
    end

    // First data flit on any link after the doorbell, and the rest of that frame
    if (capturing) begin
      for (int l = 0; l < N_LINKS; l++) begin
        if (l == int'(current.link) && link_valid[l] && link_ready[l] && !link_ctrl[l]) begin
          current.flits.push_back(link_data[l]);
          if (link_eop[l]) begin
            capturing = 0;
            samples.push_back(current);
          end
        end
      end
    end else if (open) begin
      for (int l = 0; l < N_LINKS; l++) begin
        if (open && link_valid[l] && !link_ctrl[l] && link_sop[l] && !link_vc[l]) begin
          current.first_flit = cycle;
          current.link = l;
          open = 0;
          if (trace) begin
            $display(
                "inline probe node %0d: %s W handshake at cycle %0d, first flit on link %0d %0d cycles later",
                NODE, current.plain ? "DOORBELL" : "INLINE_DB", current.doorbell, l,
                cycle - current.doorbell);
            for (int s = 0; s < STAGES; s++) begin
              if (seen[s] != 0) $display("  +%0d %s", seen[s], stage_name[s]);
            end
          end
          if (link_ready[l]) begin
            current.flits.push_back(link_data[l]);
            if (link_eop[l]) samples.push_back(current);
            else capturing = 1;
          end
        end
      end
    end

    if (wvalid && wready && is_db && !open && !capturing) begin
      open = 1;
      current.node = NODE;
      current.doorbell = cycle;
      current.first_flit = 0;
      current.link = 0;
      current.plain = is_plain;
      current.flits.delete();
      foreach (seen[s]) seen[s] = 0;
    end
  end

endmodule

bind qh_tb_node qh_tb_inline_probe #(
    .NODE(NODE)
) u_inline_probe (
    .clk         (clk),
    .wvalid      (axil.wvalid),
    .wready      (axil.wready),
    .awaddr      (axil.awaddr),
    .db_valid    (u_dut.db.valid),
    .db_ready    (u_dut.db.ready),
    .db_inline   (u_dut.db.is_inline),
    .lk_req      (u_dut.lk_sq.req_valid && u_dut.lk_sq.req_ready),
    .lk_resp     (u_dut.lk_sq.resp_valid),
    .sq_ar       (u_dut.rd_sq.ar_valid && u_dut.rd_sq.ar_ready),
    .sq_r        (u_dut.rd_sq.r_valid),
    .work_valid  (u_dut.work.valid),
    .work_ready  (u_dut.work.ready),
    .msg_valid   (u_dut.rel_tx.msg_valid),
    .msg_ready   (u_dut.rel_tx.msg_ready),
    .msg_resp    (u_dut.rel_tx.msg_resp_valid),
    .adm_valid   (u_dut.rel_tx.adm_valid),
    .adm_ready   (u_dut.rel_tx.adm_ready),
    .adm_resp    (u_dut.rel_tx.adm_resp_valid),
    .tx_ar       (u_dut.rd_tx.ar_valid && u_dut.rd_tx.ar_ready),
    .tx_r        (u_dut.rd_tx.r_valid),
    .inl_rd      (u_dut.inl.rd_valid),
    .path_req    (u_dut.txpath.req_valid && !u_dut.txpath.req_vc),
    .path_gnt    (u_dut.txpath.req_ready),
    .chain_valid (u_dut.rel_tx.chain_valid),
    .chain_ready (u_dut.rel_tx.chain_ready),
    .chain_resp  (u_dut.rel_tx.chain_resp_valid),
    .stream_valid(u_dut.txpath.s_valid),
    .stream_sop  (u_dut.txpath.s_sop),
    .link_valid  (tx_valid),
    .link_ready  (tx_ready),
    .link_sop    (tx_sop),
    .link_eop    (tx_eop),
    .link_ctrl   (tx_ctrl),
    .link_vc     (tx_vc),
    .link_data   (tx_data)
);
