// Frame capture on one link: frame bounds, header, CRC and the frame order of both buffers.
// Every frame written to a buffer gets an entry in that buffer's order queue, and a frame that
// arrives with no packet slot free keeps a slotless entry so that it can still be freed in order.
// The CRC runs on the link rather than per VC because a link carries one frame at a time.
module qh_rx_capture
  import qh_pkg::*;
#(
    parameter  int unsigned SLOTS  = 4,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Flits as qh_link writes them
    input logic                    in_valid,
    input logic [      FLIT_W-1:0] in_data,
    input logic                    in_sop,
    input logic                    in_eop,
    input logic                    in_vc,
    input logic [RXBUF_ADDR_W-1:0] in_addr,

    // Slot taken at sop
    output logic              new_valid,
    output logic [SLOT_W-1:0] new_slot,

    // Header complete
    output logic                 hdr_valid,
    output logic    [SLOT_W-1:0] hdr_slot,
    output logic                 hdr_vc,
    output qh_hdr_t              hdr,

    // Frame ended by its eop. A frame cut short by the next sop gets no end and stays unended.
    output logic                     end_valid,
    output logic [       SLOT_W-1:0] end_slot,
    output logic                     end_crc_ok,
    output logic                     end_broken,
    output logic [FRAME_FLITS_W-1:0] end_flits,

    // Head of each buffer's order queue
    output logic [N_VCS-1:0]                    head_valid,
    output logic [N_VCS-1:0]                    head_closed,
    output logic [N_VCS-1:0]                    head_slotted,
    output logic [N_VCS-1:0][       SLOT_W-1:0] head_slot,
    output logic [N_VCS-1:0][ RXBUF_ADDR_W-1:0] head_start,
    output logic [N_VCS-1:0][FRAME_FLITS_W-1:0] head_flits,
    input  logic [N_VCS-1:0]                    pop,

    output logic ev_busy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Input register
  logic                    valid_q;
  logic [      FLIT_W-1:0] data_q;
  logic                    sop_q;
  logic                    eop_q;
  logic                    vc_q;
  logic [RXBUF_ADDR_W-1:0] addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    data_q <= in_data;
    sop_q  <= in_sop;
    eop_q  <= in_eop;
    vc_q   <= in_vc;
    addr_q <= in_addr;
  end

  // Order queues
  logic [N_VCS-1:0][DEPTH-1:0] entry_slotted;
  logic [N_VCS-1:0][DEPTH-1:0][SLOT_W-1:0] entry_slot;
  logic [N_VCS-1:0][DEPTH-1:0][RXBUF_ADDR_W-1:0] entry_start;
  logic [N_VCS-1:0][DEPTH-1:0][FRAME_FLITS_W-1:0] entry_flits;
  logic [N_VCS-1:0][PTR_W-1:0] head_ptr;
  logic [N_VCS-1:0][PTR_W-1:0] tail_ptr;
  logic [N_VCS-1:0][CNT_W-1:0] count;
  logic [N_VCS-1:0] open;
  logic [N_VCS-1:0] broken;
  logic [N_VCS-1:0] ending;
  logic [N_VCS-1:0][FLIT_W-1:0] first_flit;

  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] slot_freed;
  logic slot_free_any;
  logic [SLOT_W-1:0] slot_free;

  logic [31:0] crc;

  // Lowest free slot
  always_comb begin
    slot_free_any = 1'b0;
    slot_free = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_busy[i]) begin
        slot_free_any = 1'b1;
        slot_free = SLOT_W'(i);
      end
    end
  end

  // Flit decode
  logic [PTR_W-1:0] last;
  logic [FRAME_FLITS_W-1:0] index;
  logic last_slotted;
  logic full;
  logic merge;
  logic push;
  logic push_slotted;
  logic extend;
  logic closing;
  logic [FLIT_W-1:0] crc_data;
  logic [31:0] crc_next;

  always_comb begin
    last = tail_ptr[vc_q] - 1'b1;
    index = entry_flits[vc_q][last];
    last_slotted = entry_slotted[vc_q][last];
    full = (count[vc_q] == CNT_W'(DEPTH));

    // A full queue always ends in a slotless entry, which takes further frames as one run
    merge = valid_q && sop_q && full;
    push = valid_q && sop_q && !full;
    push_slotted = push && slot_free_any && (count[vc_q] < CNT_W'(DEPTH - 1));
    extend = valid_q && !sop_q && open[vc_q];
    closing = valid_q && eop_q && (sop_q || open[vc_q]);

    crc_data = data_q;
    if (sop_q) crc_data[HDR_CMARK_BIT] = 1'b0;
    crc_next = crc32_step128(sop_q ? CRC_INIT : crc, crc_data);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      count <= '0;
      open <= '0;
      broken <= '0;
      ending <= '0;
      slot_busy <= '0;
      crc <= CRC_INIT;
    end else begin
      for (int v = 0; v < N_VCS; v++) begin
        logic pushed;
        pushed = push && (vc_q == 1'(v));
        if (pop[v]) head_ptr[v] <= head_ptr[v] + 1'b1;
        if (pushed) tail_ptr[v] <= tail_ptr[v] + 1'b1;
        count[v] <= count[v] + CNT_W'(pushed) - CNT_W'(pop[v]);
      end

      if (valid_q) begin
        if (sop_q) begin
          open[vc_q] <= !eop_q;
          broken[vc_q] <= 1'b0;
          first_flit[vc_q] <= data_q;
        end else if (open[vc_q] && eop_q) begin
          open[vc_q] <= 1'b0;
        end

        // The other VC's open frame lost its place in the link CRC
        if (open[!vc_q]) broken[!vc_q] <= 1'b1;
        crc <= crc_next;
      end

      ending <= closing ? N_VCS'(1) << vc_q : '0;

      slot_busy <= (slot_busy & ~slot_freed) | (push_slotted ? SLOTS'(1) << slot_free : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_slotted[vc_q][tail_ptr[vc_q]] <= push_slotted;
      entry_slot[vc_q][tail_ptr[vc_q]] <= slot_free;
      entry_start[vc_q][tail_ptr[vc_q]] <= addr_q;
      entry_flits[vc_q][tail_ptr[vc_q]] <= FRAME_FLITS_W'(1);
    end
    if (merge || extend) begin
      entry_flits[vc_q][last] <= index + 1'b1;
    end
  end

  // Slots come back when their entry leaves the queue
  always_comb begin
    slot_freed = '0;
    for (int v = 0; v < N_VCS; v++) begin
      if (pop[v] && entry_slotted[v][head_ptr[v]]) begin
        slot_freed[entry_slot[v][head_ptr[v]]] = 1'b1;
      end
    end
  end

  // Events towards the slot table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_valid <= 1'b0;
      hdr_valid <= 1'b0;
      end_valid <= 1'b0;
      ev_busy   <= 1'b0;
    end else begin
      new_valid <= push_slotted;
      hdr_valid <= extend && last_slotted && (index == FRAME_FLITS_W'(1));
      end_valid <= closing && (sop_q ? push_slotted : last_slotted);
      ev_busy   <= merge || (push && !push_slotted);
    end
  end

  always_ff @(posedge clk) begin
    new_slot <= slot_free;
    hdr_slot <= entry_slot[vc_q][last];
    hdr_vc <= vc_q;
    hdr <= qh_hdr_t'({data_q, first_flit[vc_q]});

    end_slot <= sop_q ? slot_free : entry_slot[vc_q][last];
    end_crc_ok <= (~crc == data_q[31:0]);
    end_broken <= !sop_q && broken[vc_q];
    end_flits <= sop_q ? FRAME_FLITS_W'(1) : index + 1'b1;
  end

  // Queue heads
  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      logic [PTR_W-1:0] h;
      logic tail_is_head;
      h = head_ptr[v];
      tail_is_head = (PTR_W'(tail_ptr[v] - 1'b1) == h);
      head_valid[v] = (count[v] != '0);
      // Held back for the cycle in which its end reaches the slot table
      head_closed[v] = !((open[v] || ending[v]) && tail_is_head);
      head_slotted[v] = entry_slotted[v][h];
      head_slot[v] = entry_slot[v][h];
      head_start[v] = entry_start[v][h];
      head_flits[v] = entry_flits[v][h];
    end
  end

endmodule
