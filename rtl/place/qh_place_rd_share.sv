// Read port of translation shared with the free list reads of placement. Tag bit 7 marks the
// reads of placement, so data goes back by tag. A request once offered stays selected until the
// arbiter takes it, because neither client may see its address change under it.
module qh_place_rd_share
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    qh_axi_rd_if.arbiter tpt,
    qh_axi_rd_if.arbiter place,
    qh_axi_rd_if.client  host
);

  localparam int unsigned OWNER_BIT = CLIENT_TAG_W - 1;

  logic pick_place;
  logic held;
  logic held_place;
  logic turn_place;

  always_comb begin
    if (held) pick_place = held_place;
    else if (tpt.ar_valid && place.ar_valid) pick_place = turn_place;
    else pick_place = place.ar_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_place <= 1'b0;
      turn_place <= 1'b0;
    end else begin
      held <= host.ar_valid && !host.ar_ready;
      held_place <= pick_place;
      if (host.ar_valid && host.ar_ready) turn_place <= !pick_place;
    end
  end

  assign host.ar_valid = pick_place ? place.ar_valid : tpt.ar_valid;
  assign host.ar_addr = pick_place ? place.ar_addr : tpt.ar_addr;
  assign host.ar_len = pick_place ? place.ar_len : tpt.ar_len;
  assign host.ar_tag = pick_place ? {1'b1, place.ar_tag[OWNER_BIT-1:0]} :
      {1'b0, tpt.ar_tag[OWNER_BIT-1:0]};
  assign tpt.ar_ready = host.ar_ready && !pick_place;
  assign place.ar_ready = host.ar_ready && pick_place;

  // Data by tag
  assign tpt.r_valid = host.r_valid && !host.r_tag[OWNER_BIT];
  assign place.r_valid = host.r_valid && host.r_tag[OWNER_BIT];
  assign tpt.r_data = host.r_data;
  assign tpt.r_resp = host.r_resp;
  assign tpt.r_last = host.r_last;
  assign tpt.r_tag = {1'b0, host.r_tag[OWNER_BIT-1:0]};
  assign place.r_data = host.r_data;
  assign place.r_resp = host.r_resp;
  assign place.r_last = host.r_last;
  assign place.r_tag = {1'b0, host.r_tag[OWNER_BIT-1:0]};

endmodule
