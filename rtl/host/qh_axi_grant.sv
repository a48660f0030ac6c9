// Client grant and ID bookkeeping shared by the read and write sides of the AXI4 master. Clients
// are taken round robin while an ID is free and the client is below its cap, and each ID records
// the client and tag that its responses go back to.
module qh_axi_grant
  import qh_pkg::*;
#(
    parameter int unsigned N_CLIENTS = 4,
    parameter int unsigned CLIENT_W = 2,
    parameter int unsigned N_IDS = 64,
    parameter logic [N_CLIENTS-1:0][AXI_IDW:0] CAPS = '{default: 32},
    localparam int unsigned COUNT_W = AXI_IDW + 1
) (
    input logic clk,
    input logic por_n,

    // Requests
    input  logic [N_CLIENTS-1:0]                   req_valid,
    input  logic [N_CLIENTS-1:0][CLIENT_TAG_W-1:0] req_tag,
    input  logic                                   open,
    output logic                                   grant,
    output logic [ CLIENT_W-1:0]                   pick,
    output logic [  AXI_IDW-1:0]                   new_id,
    output logic                                   id_available,

    // Responses: owner of ret_id, and the ID freed when ret_done
    input  logic [     AXI_IDW-1:0] ret_id,
    input  logic                    ret_done,
    output logic [    CLIENT_W-1:0] ret_owner,
    output logic [CLIENT_TAG_W-1:0] ret_tag,

    output logic [N_CLIENTS-1:0][COUNT_W-1:0] held,
    output logic [  COUNT_W-1:0]              free_count
);

  logic [CLIENT_W-1:0] owner[N_IDS];
  logic [CLIENT_TAG_W-1:0] owner_tag[N_IDS];
  logic [N_CLIENTS-1:0] eligible;
  logic [CLIENT_W-1:0] rr_next;
  logic found;

  always_comb begin
    for (int unsigned c = 0; c < N_CLIENTS; c++) begin
      eligible[c] = req_valid[c] && (held[c] < CAPS[c]);
    end
  end

  always_comb begin
    pick  = rr_next;
    found = 1'b0;
    for (int unsigned k = 0; k < N_CLIENTS; k++) begin
      int unsigned c;
      c = int'(rr_next) + k;
      if (c >= N_CLIENTS) c = c - N_CLIENTS;
      if (!found && eligible[c]) begin
        pick  = CLIENT_W'(c);
        found = 1'b1;
      end
    end
  end

  assign grant = open && found && id_available;

  always_ff @(posedge clk) begin
    if (!por_n) rr_next <= '0;
    else if (grant) rr_next <= (32'(pick) == N_CLIENTS - 1) ? '0 : pick + 1'b1;
  end

  qh_id_pool #(
      .DEPTH(N_IDS)
  ) u_pool (
      .clk       (clk),
      .rst_n     (por_n),
      .take      (grant),
      .available (id_available),
      .take_id   (new_id),
      .give      (ret_done),
      .give_id   (ret_id),
      .free_count(free_count)
  );

  always_ff @(posedge clk) begin
    if (grant) begin
      owner[new_id] <= pick;
      owner_tag[new_id] <= req_tag[pick];
    end
  end

  assign ret_owner = owner[ret_id];
  assign ret_tag = owner_tag[ret_id];

  // IDs held per client
  always_ff @(posedge clk) begin
    if (!por_n) begin
      held <= '0;
    end else begin
      for (int unsigned c = 0; c < N_CLIENTS; c++) begin
        held[c] <= held[c] + COUNT_W'(grant && (pick == CLIENT_W'(c)))
            - COUNT_W'(ret_done && (ret_owner == CLIENT_W'(c)));
      end
    end
  end

endmodule
