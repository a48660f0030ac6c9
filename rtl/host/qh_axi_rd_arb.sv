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

  // ID pool and owner table
  logic id_available;
  logic [AXI_IDW-1:0] new_id;
  logic [COUNT_W-1:0] free_count;
  logic [CLIENT_W-1:0] owner[N_IDS];
  logic [CLIENT_TAG_W-1:0] owner_tag[N_IDS];
  logic [N_CLIENTS-1:0][COUNT_W-1:0] held;

  // Arbitration
  logic [N_CLIENTS-1:0] eligible;
  logic [CLIENT_W-1:0] rr_next;
  logic [CLIENT_W-1:0] pick;
  logic found;
  logic grant;
  logic slice_ready;

  // Response stage
  logic beat_valid;
  logic [AXI_IDW-1:0] beat_id;
  logic [1:0] beat_resp;
  logic beat_last;
  logic [CLIENT_W-1:0] beat_owner;
  logic id_done;

  always_comb begin
    for (int unsigned c = 0; c < N_CLIENTS; c++) begin
      eligible[c] = ar_valid[c] && (held[c] < CAPS[c]);
    end
  end

  always_comb begin
    pick  = rr_next;
    found = 1'b0;
    for (int unsigned k = 0; k < N_CLIENTS; k++) begin
      if (!found && eligible[CLIENT_W'(rr_next+CLIENT_W'(k))]) begin
        pick  = CLIENT_W'(rr_next + CLIENT_W'(k));
        found = 1'b1;
      end
    end
  end

  assign grant = accept && found && id_available && slice_ready;

  always_comb begin
    ar_ready = '0;
    if (grant) ar_ready[pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!por_n) rr_next <= '0;
    else if (grant) rr_next <= pick + 1'b1;
  end

  qh_id_pool #(
      .DEPTH(N_IDS)
  ) u_pool (
      .clk       (clk),
      .rst_n     (por_n),
      .take      (grant),
      .available (id_available),
      .take_id   (new_id),
      .give      (id_done),
      .give_id   (beat_id),
      .free_count(free_count)
  );

  always_ff @(posedge clk) begin
    if (grant) begin
      owner[new_id] <= pick;
      owner_tag[new_id] <= ar_tag[pick];
    end
  end

  // IDs held per client
  always_ff @(posedge clk) begin
    if (!por_n) begin
      held <= '0;
    end else begin
      for (int unsigned c = 0; c < N_CLIENTS; c++) begin
        held[c] <= held[c] + COUNT_W'(grant && (pick == CLIENT_W'(c)))
            - COUNT_W'(id_done && (beat_owner == CLIENT_W'(c)));
      end
    end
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

  // Read data, registered once and routed by ID
  always_ff @(posedge clk) begin
    if (!por_n) begin
      m_axi_rready <= 1'b0;
      beat_valid   <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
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

  assign beat_owner = owner[beat_id];
  assign id_done = beat_valid && beat_last;

  always_comb begin
    r_valid = '0;
    if (beat_valid && !drain) r_valid[beat_owner] = 1'b1;
  end

  assign r_resp = beat_resp;
  assign r_last = beat_last;
  assign r_tag = owner_tag[beat_id];

  assign error_event = beat_valid && beat_resp[1];
  assign idle = (free_count == COUNT_W'(N_IDS));

endmodule
