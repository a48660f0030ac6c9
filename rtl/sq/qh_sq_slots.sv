// Free-slot map of the qh_sq lists and the registered pick of the lowest free slot
module qh_sq_slots
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The registered candidate, not usable in the cycle after it was taken
    output logic              slot_ok,
    output logic [SLOT_W-1:0] slot_cand,

    // Takers: a doorbell activation and a promotion, which keeps its slot until its lookup ends
    input  logic              alloc,
    input  logic              take_start,
    output logic [SLOT_W-1:0] take_slot,
    input  logic              take_return,

    // Slots given back by the lists and by the group stage
    input logic              list_free_valid,
    input logic [SLOT_W-1:0] list_free,
    input logic              stage_free_valid,
    input logic [SLOT_W-1:0] stage_free
);

  localparam int unsigned SLOT_GROUP_W = 32;
  localparam int unsigned N_SLOT_GROUPS = N_SLOTS / SLOT_GROUP_W;
  localparam int unsigned SLOT_GROUP_IDX_W = $clog2(N_SLOT_GROUPS);

  logic [N_SLOTS-1:0] slot_free_map;
  logic [N_SLOT_GROUPS-1:0] slot_group_any;
  logic [SLOT_GROUP_IDX_W-1:0] slot_group;
  logic [SLOT_W-1:0] slot_next;
  logic [SLOT_W-1:0] slot_cand_q;
  logic slot_cand_valid_q;
  logic slot_alloc_prev;

  for (genvar g = 0; g < N_SLOT_GROUPS; g++) begin : g_slot_any
    assign slot_group_any[g] = |slot_free_map[g*SLOT_GROUP_W+:SLOT_GROUP_W];
  end

  assign slot_group = lowest32(slot_group_any);
  assign slot_next = {slot_group, lowest32(slot_free_map[slot_group*SLOT_GROUP_W+:SLOT_GROUP_W])};
  assign slot_ok = slot_cand_valid_q && !slot_alloc_prev;
  assign slot_cand = slot_cand_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free_map <= '1;
      slot_cand_q <= '0;
      slot_cand_valid_q <= 1'b0;
      slot_alloc_prev <= 1'b0;
      take_slot <= '0;
    end else begin
      slot_cand_q <= slot_next;
      slot_cand_valid_q <= |slot_group_any;
      slot_alloc_prev <= alloc || take_start;
      if (alloc) slot_free_map[slot_cand_q] <= 1'b0;
      if (take_start) begin
        slot_free_map[slot_cand_q] <= 1'b0;
        take_slot <= slot_cand_q;
      end
      if (list_free_valid) slot_free_map[list_free] <= 1'b1;
      if (stage_free_valid) slot_free_map[stage_free] <= 1'b1;
      if (take_return) slot_free_map[take_slot] <= 1'b1;
    end
  end

endmodule
