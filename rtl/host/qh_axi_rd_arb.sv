// Read side of the AXI4 master. Clients are granted round robin while an ID is free and the
// client is below its cap, and each ID records the client and tag that R beats go back to.
// The block runs on por_n. While drain is high no new read starts, and R beats of the reads
// that were open at an rst_n pulse are taken from the bus and dropped.
module qh_axi_rd_arb
  import qh_pkg::*;
#(
    parameter int unsigned N_CLIENTS = 4,
    parameter int unsigned CLIENT_W = 2,
    parameter logic [N_CLIENTS-1:0][AXI_IDW:0] CAPS = '{default: 32}
) (
    input logic clk,
    input logic por_n,
    input logic accept,
    input logic drain,

    // Clients
    input  logic [   N_CLIENTS-1:0]                   ar_valid,
    output logic [   N_CLIENTS-1:0]                   ar_ready,
    input  logic [   N_CLIENTS-1:0][      AXI_AW-1:0] ar_addr,
    input  logic [   N_CLIENTS-1:0][    AXI_LENW-1:0] ar_len,
    input  logic [   N_CLIENTS-1:0][CLIENT_TAG_W-1:0] ar_tag,
    output logic [   N_CLIENTS-1:0]                   r_valid,
    output logic [      AXI_DW-1:0]                   r_data,
    output logic [             1:0]                   r_resp,
    output logic                                      r_last,
    output logic [CLIENT_TAG_W-1:0]                   r_tag,

    // Master port
    output logic [ AXI_IDW-1:0] m_axi_arid,
    output logic [  AXI_AW-1:0] m_axi_araddr,
    output logic [AXI_LENW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [ AXI_IDW-1:0] m_axi_rid,
    input  logic [  AXI_DW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    output logic idle,
    output logic error_event
);

  localparam int unsigned N_IDS = AXI_MAX_RD;
  localparam int unsigned COUNT_W = AXI_IDW + 1;
  localparam int unsigned AR_W = AXI_IDW + AXI_AW + AXI_LENW;

  // ID grant
  logic [AXI_IDW-1:0] new_id;
  logic [COUNT_W-1:0] free_count;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic id_available;
  logic [N_CLIENTS-1:0][COUNT_W-1:0] held;
  /* verilator lint_on UNUSEDSIGNAL */

  // Arbitration
  logic [CLIENT_W-1:0] pick;
  logic grant;
  logic slice_ready;

  // Response stage
  logic beat_valid;
  logic [AXI_IDW-1:0] beat_id;
  logic [1:0] beat_resp;
  logic beat_last;
  logic [CLIENT_W-1:0] beat_owner;
  logic id_done;

  qh_axi_grant #(
      .N_CLIENTS(N_CLIENTS),
      .CLIENT_W (CLIENT_W),
      .N_IDS    (N_IDS),
      .CAPS     (CAPS)
  ) u_grant (
      .clk         (clk),
      .por_n       (por_n),
      .req_valid   (ar_valid),
      .req_tag     (ar_tag),
      .open        (accept && slice_ready),
      .grant       (grant),
      .pick        (pick),
      .new_id      (new_id),
      .id_available(id_available),
      .ret_id      (beat_id),
      .ret_done    (id_done),
      .ret_owner   (beat_owner),
      .ret_tag     (r_tag),
      .held        (held),
      .free_count  (free_count)
  );

  always_comb begin
    ar_ready = '0;
    if (grant) ar_ready[pick] = 1'b1;
  end

  // Address channel
  qh_axi_slice #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk      (clk),
      .rst_n    (por_n),
      .in_valid (grant),
      .in_ready (slice_ready),
      .in_data  ({new_id, ar_addr[pick], ar_len[pick]}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;

  // Ready is gated by por_n so that it is low in the first cycle of a power-on reset
  logic rready_q;

  assign m_axi_rready = rready_q && por_n;

  // Read data, registered once and routed by ID
  always_ff @(posedge clk) begin
    if (!por_n) begin
      rready_q <= 1'b0;
      beat_valid   <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      beat_valid   <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      beat_id <= m_axi_rid;
      beat_resp <= m_axi_rresp;
      beat_last <= m_axi_rlast;
      r_data <= m_axi_rdata;
    end
  end

  assign id_done = beat_valid && beat_last;

  always_comb begin
    r_valid = '0;
    if (beat_valid && !drain) r_valid[beat_owner] = 1'b1;
  end

  assign r_resp = beat_resp;
  assign r_last = beat_last;

  assign error_event = beat_valid && beat_resp[1];
  assign idle = (free_count == COUNT_W'(N_IDS));

endmodule
