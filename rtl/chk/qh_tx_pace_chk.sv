// Checker bound into qh_tx_pace
module qh_tx_pace_chk
  import qh_pkg::*;
  import qh_tx_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [  SLOTS-1:0][CTX_IDX_W-1:0] slot_idx,
    input logic [  SLOTS-1:0][   PACE_W-1:0] slot_gap,
    input logic                              take_valid,
    input logic [ SLOT_W-1:0]                take_slot,
    input logic                              grant_valid,
    input logic [ SLOT_W-1:0]                grant_slot,
    input logic                              return_valid,
    input logic [ SLOT_W-1:0]                return_slot,
    input logic [  SLOTS-1:0]                hold,
    input logic [ENTRIES-1:0]                valid,
    input logic [ENTRIES-1:0]                busy,
    input logic [ENTRIES-1:0][CTX_IDX_W-1:0] idx,
    input logic [ENTRIES-1:0][   PACE_W-1:0] left
);

  // Launch only what is not held, by the registered hold and by the entries as they are now
  logic [ENTRIES-1:0] take_match;
  logic take_holding;
  logic entry_free;

  always_comb begin
    take_holding = 1'b0;
    entry_free = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      take_match[k] = valid[k] && (idx[k] == slot_idx[take_slot]);
      if (take_match[k] && (busy[k] || (left[k] != '0))) take_holding = 1'b1;
      if (!valid[k] || (!busy[k] && (left[k] == '0))) entry_free = 1'b1;
    end
  end

  a_take_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !hold[take_slot]);

  a_take_entry_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_valid && (slot_gap[take_slot] != '0) |->
                   !take_holding && ((take_match != '0) || entry_free));

  // One entry per connection
  for (genvar k = 0; k < ENTRIES; k++) begin : g_unique
    for (genvar j = k + 1; j < ENTRIES; j++) begin : g_pair
      a_one_entry :
      assert property (@(posedge clk) disable iff (!rst_n) !(valid[k] && valid[j] && (idx[k] == idx[j])));
    end
  end

  // A paced grant ends a busy entry of its connection
  logic [ENTRIES-1:0] grant_busy;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      grant_busy[k] = valid[k] && busy[k] && (idx[k] == slot_idx[grant_slot]);
    end
  end

  a_grant_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_valid && (slot_gap[grant_slot] != '0) |-> $onehot(
      grant_busy
  ));

  // A paced packet given back ends the busy entry of its connection
  logic [ENTRIES-1:0] return_busy;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      return_busy[k] = valid[k] && busy[k] && (idx[k] == slot_idx[return_slot]);
    end
  end

  a_return_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   return_valid && (slot_gap[return_slot] != '0) |-> $onehot(
      return_busy
  ));

  // Two paced packets of one connection are granted at least pace_gap cycles apart
  logic [ENTRIES-1:0][31:0] since;
  logic [ENTRIES-1:0][CTX_IDX_W-1:0] last_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= '1;
      last_idx <= '0;
    end else begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (grant_valid && (slot_gap[grant_slot] != '0) && grant_busy[k]) begin
          since[k] <= '0;
          last_idx[k] <= slot_idx[grant_slot];
        end else if (since[k] != '1) begin
          since[k] <= since[k] + 1;
        end
      end
    end
  end

  for (genvar k = 0; k < ENTRIES; k++) begin : g_spacing
    a_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
                     grant_valid && (slot_gap[grant_slot] != '0) && grant_busy[k] &&
                     (last_idx[k] == slot_idx[grant_slot]) |->
                     since[k] >= 32'(slot_gap[grant_slot]));
  end

endmodule

bind qh_tx_pace qh_tx_pace_chk #(
    .ENTRIES(ENTRIES)
) u_pace_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_idx    (slot_idx),
    .slot_gap    (slot_gap),
    .take_valid  (take_valid),
    .take_slot   (take_slot),
    .grant_valid (grant_valid),
    .grant_slot  (grant_slot),
    .return_valid(return_valid),
    .return_slot (return_slot),
    .hold        (hold),
    .valid       (valid),
    .busy        (busy),
    .idx         (idx),
    .left        (left)
);
