// Framing and space of the two receive buffers (one per VC) of one link. Deskewed data flits are
// checked against the frame rules and written at consecutive addresses, and the cumulative
// available count that the link advertises grows with every flit freed or dropped with credit.
// On a path of several links each lane keeps the frame rules for its own share of a frame, which
// starts at the flit marked first and is charged like a frame of its own.
module qh_link_frame
  import qh_pkg::*;
#(
    // Smaller only in the formal proofs
    parameter int unsigned BUF_FLITS  = RXBUF_FLITS,
    parameter int unsigned CREDIT_MIN = FRAME_CREDIT_MIN
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic [FLIT_W-1:0] in_data,
    input logic              in_sop,
    input logic              in_eop,
    input logic              in_vc,
    input logic              in_first,
    input logic              in_drop,
    input logic [       1:0] in_width,
    input logic              restart,

    // The path's frame ended on another lane, or was cut by an init on another link
    input logic in_end,
    input logic in_end_vc,
    input logic cut,

    output logic                   wr_valid,
    output logic [     FLIT_W-1:0] wr_data,
    output logic                   wr_sop,
    output logic                   wr_eop,
    output logic                   wr_vc,
    output logic                   wr_first,
    output logic [RXBUF_PTR_W-1:0] wr_addr,
    output logic [            1:0] wr_width,

    input logic                     free_valid,
    input logic                     free_vc,
    input logic [FRAME_FLITS_W-1:0] free_flits,

    output logic [N_VCS-1:0][ CREDIT_W-1:0] avail,
    output logic [N_VCS-1:0][RXBUF_PTR_W:0] occ,
    output logic                            ev_framing
);

  localparam int unsigned OCC_W = RXBUF_PTR_W + 1;
  localparam int unsigned COUNT_W = FRAME_FLITS_W;

  // Wide enough for a peer that ignores the floor and fills the buffer with 3-flit frames
  localparam int unsigned HELD_W = $clog2((BUF_FLITS / 3 + 1) * CREDIT_MIN + BUF_FLITS + 1);

  // Frames longer than the widest path's maximum frame are cut here
  localparam int unsigned FRAME_LIMIT = (MAX_FRAME_FLITS + N_LINKS - 1) / N_LINKS * N_LINKS;

  logic [N_VCS-1:0][OCC_W-1:0] occ_next;
  logic [N_VCS-1:0][RXBUF_PTR_W-1:0] wr_ptr;
  logic [N_VCS-1:0] open;
  logic [N_VCS-1:0] skipping;
  logic [N_VCS-1:0][COUNT_W-1:0] count;
  logic [N_VCS-1:0] accept;
  logic [N_VCS-1:0] discard;
  logic [N_VCS-1:0] past_floor;
  logic [N_VCS-1:0] overrun;
  logic [N_VCS-1:0] drop_first;
  logic [N_VCS-1:0] freed;
  logic [N_VCS-1:0][HELD_W-1:0] held;
  logic [N_VCS-1:0][HELD_W-1:0] held_next;
  logic [CHARGE_W-1:0] accept_charge;
  logic [FRAME_FLITS_W-1:0] free_charge;
  logic [COUNT_W-1:0] limit;

  // Credit floor. A frame of n flits costs max(n, CREDIT_MIN), counted as it arrives and
  // given back when it is freed, so the count after an init matches what the peer will get back.
  assign free_charge = (free_flits < FRAME_FLITS_W'(CREDIT_MIN)) ?
      FRAME_FLITS_W'(CREDIT_MIN) : free_flits;
  assign accept_charge = in_first ? CHARGE_W'(CREDIT_MIN) : CHARGE_W'(past_floor[in_vc]);
  assign limit = COUNT_W'(FRAME_LIMIT >> (in_width[1] ? 2'd2 : in_width));

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      logic mine;
      logic full;
      mine = in_valid && (in_vc == 1'(v));
      full = (occ[v] == OCC_W'(BUF_FLITS));
      accept[v] = mine && !full && !in_drop && (in_first || (open[v] && (count[v] != limit)));
      discard[v] = mine && (in_drop || !full) && !accept[v];
      overrun[v] = mine && full && !in_drop;
      drop_first[v] = mine && in_drop && in_first;
      freed[v] = free_valid && (free_vc == 1'(v));
      past_floor[v] = (count[v] >= COUNT_W'(CREDIT_MIN));
      occ_next[v] = occ[v] + OCC_W'(accept[v]) - (freed[v] ? OCC_W'(free_flits) : '0);
      held_next[v] = held[v] + (accept[v] ? HELD_W'(accept_charge) : '0) -
          (freed[v] ? HELD_W'(free_charge) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ <= '0;
      held <= '0;
      wr_ptr <= '0;
      open <= '0;
      skipping <= '0;
      count <= '0;
      for (int v = 0; v < N_VCS; v++) avail[v] <= CREDIT_W'(BUF_FLITS);
    end else begin
      occ  <= occ_next;
      held <= held_next;
      for (int v = 0; v < N_VCS; v++) begin
        if (accept[v]) begin
          wr_ptr[v] <= wr_ptr[v] + 1'b1;
          open[v]   <= !in_eop;
          count[v]  <= in_first ? COUNT_W'(1) : count[v] + 1'b1;
          if (in_first) skipping[v] <= 1'b0;
        end
        if (in_end && (in_end_vc == 1'(v))) open[v] <= 1'b0;
        // Dropped flits keep their place in the frame, so those inside the floor stay free
        if (discard[v]) begin
          open[v] <= 1'b0;
          skipping[v] <= 1'b1;
          if (drop_first[v]) count[v] <= COUNT_W'(1);
          else if (!past_floor[v]) count[v] <= count[v] + 1'b1;
        end

        // The peer did not restart this link, so its place count goes on for the flits it
        // still sends of the cut frame, and they are no further framing drop
        if (cut) begin
          open[v] <= 1'b0;
          if (open[v]) skipping[v] <= 1'b1;
        end

        // The peer restarts from zero, so we advertise only the space not yet freed
        if (restart) begin
          avail[v] <= CREDIT_W'(BUF_FLITS) - CREDIT_W'(held_next[v]);
          open[v] <= 1'b0;
          skipping[v] <= 1'b0;
          count[v] <= '0;
        end else begin
          // A dropped flit goes straight back to the peer with exactly the credit it was charged
          avail[v] <= avail[v] + (freed[v] ? CREDIT_W'(free_charge) : '0) +
              (drop_first[v] ? CREDIT_W'(CREDIT_MIN) : CREDIT_W'(discard[v] && past_floor[v]));
        end
      end
    end
  end

  // Buffer write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= |accept;
    end
  end

  always_ff @(posedge clk) begin
    wr_data <= in_data;
    wr_sop <= in_sop;
    wr_eop <= in_eop;
    wr_vc <= in_vc;
    wr_first <= in_first;
    wr_addr <= wr_ptr[in_vc];
    wr_width <= in_width;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_framing <= 1'b0;
    end else begin
      ev_framing <= (!in_drop && (|(discard & ~open & ~skipping))) || (|overrun);
    end
  end

endmodule
