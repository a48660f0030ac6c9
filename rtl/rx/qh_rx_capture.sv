// Frame capture on one link: frame bounds, header, CRC and the frame order of both buffers.
// Every frame written to a buffer gets an entry in that buffer's order queue. A frame that finds
// no packet slot waits in the buffer with its credit held, and once it has closed and a slot is
// free its header and first payload flits are read back from the buffer and handed over with the
// end status kept in its entry. The CRC runs on the link rather than per VC because a link carries one frame at a time.
// A striped path brings up to four flits of one frame a cycle, which are taken in frame order.
module qh_rx_capture
  import qh_pkg::*;
#(
    parameter  int unsigned SLOTS  = 4,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Flits as qh_link writes them, in_flits + 1 of them from in_data[0] on. Only the first can be
    // a start of frame and only the last an end.
    input logic                                in_valid,
    input logic [             1:0]             in_flits,
    input logic [     N_LINKS-1:0][FLIT_W-1:0] in_data,
    input logic                                in_sop,
    input logic                                in_eop,
    input logic                                in_vc,
    input logic [RXBUF_ADDR_W-1:0]             in_addr,
    input logic [             1:0]             in_width,
    input logic                                in_cut,

    // Slot taken at sop
    output logic              new_valid,
    output logic [SLOT_W-1:0] new_slot,

    // Header complete
    output logic                 hdr_valid,
    output logic    [SLOT_W-1:0] hdr_slot,
    output logic                 hdr_vc,
    output qh_hdr_t              hdr,
    output logic    [       1:0] hdr_width,

    // First two payload flits, the operands of a read or atomic request
    output logic [       1:0]             opd_valid,
    output logic [SLOT_W-1:0]             opd_slot,
    output logic [       1:0][FLIT_W-1:0] opd_data,

    // Frame ended by its eop. A frame cut short by the next sop gets no end and stays unended.
    output logic                     end_valid,
    output logic [       SLOT_W-1:0] end_slot,
    output logic                     end_crc_ok,
    output logic                     end_broken,
    output logic [FRAME_FLITS_W-1:0] end_flits,

    // Header read back for a frame that waited for its slot
    output logic                    fetch_valid,
    output logic                    fetch_vc,
    output logic [RXBUF_ADDR_W-1:0] fetch_addr,
    input  logic                    fetch_take,
    input  logic                    fetch_data_valid,
    input  logic [    4*FLIT_W-1:0] fetch_data,

    // That frame handed over whole: slot, header and end
    output logic                        late_valid,
    output logic    [       SLOT_W-1:0] late_slot,
    output logic                        late_vc,
    output qh_hdr_t                     late_hdr,
    output logic    [              1:0] late_width,
    output logic    [     2*FLIT_W-1:0] late_operands,
    output logic                        late_hdr_in,
    output logic                        late_ended,
    output logic                        late_crc_ok,
    output logic                        late_broken,
    output logic    [FRAME_FLITS_W-1:0] late_flits,

    // Head of each buffer's order queue
    output logic [N_VCS-1:0]                    head_valid,
    output logic [N_VCS-1:0]                    head_closed,
    output logic [N_VCS-1:0]                    head_slotted,
    output logic [N_VCS-1:0][       SLOT_W-1:0] head_slot,
    output logic [N_VCS-1:0][ RXBUF_ADDR_W-1:0] head_start,
    output logic [N_VCS-1:0][FRAME_FLITS_W-1:0] head_flits,
    input  logic [N_VCS-1:0]                    pop,

    // Frames queued before the last receive regrouping
    input  logic             regroup,
    output logic [N_VCS-1:0] older_queued,

    output logic ev_busy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned USE_W = $clog2(SLOTS + 1);
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum logic [1:0] {
    ENTRY_WAIT,
    ENTRY_READY,
    ENTRY_DROP
  } entry_e;

  // Input register
  logic                                valid_q;
  logic                                cut_q;
  logic [             1:0]             flits_q;
  logic [     N_LINKS-1:0][FLIT_W-1:0] data_q;
  logic                                sop_q;
  logic                                eop_q;
  logic                                vc_q;
  logic [RXBUF_ADDR_W-1:0]             addr_q;
  logic [             1:0]             width_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      cut_q   <= 1'b0;
    end else begin
      valid_q <= in_valid;
      cut_q   <= in_cut;
    end
  end

  always_ff @(posedge clk) begin
    flits_q <= in_flits;
    data_q <= in_data;
    sop_q <= in_sop;
    eop_q <= in_eop;
    vc_q <= in_vc;
    addr_q <= in_addr;
    width_q <= in_width;
  end

  // Order queues
  entry_e [N_VCS-1:0][DEPTH-1:0] entry_state;
  logic [N_VCS-1:0][DEPTH-1:0][SLOT_W-1:0] entry_slot;
  logic [N_VCS-1:0][DEPTH-1:0][RXBUF_ADDR_W-1:0] entry_start;
  logic [N_VCS-1:0][DEPTH-1:0][FRAME_FLITS_W-1:0] entry_flits;
  logic [N_VCS-1:0][DEPTH-1:0][1:0] entry_width;
  logic [N_VCS-1:0][DEPTH-1:0] entry_closed;
  logic [N_VCS-1:0][DEPTH-1:0] entry_ended;
  logic [N_VCS-1:0][DEPTH-1:0] entry_crc_ok;
  logic [N_VCS-1:0][DEPTH-1:0] entry_broken;
  logic [N_VCS-1:0][PTR_W-1:0] head_ptr;
  logic [N_VCS-1:0][PTR_W-1:0] tail_ptr;
  logic [N_VCS-1:0][PTR_W-1:0] wait_ptr;
  logic [N_VCS-1:0][CNT_W-1:0] count;
  logic [N_VCS-1:0][CNT_W-1:0] settled;
  logic [N_VCS-1:0][CNT_W-1:0] count_next;
  logic [N_VCS-1:0][CNT_W-1:0] older;
  logic [N_VCS-1:0] open;
  logic [N_VCS-1:0] broken;
  logic [N_VCS-1:0] ending;
  logic [N_VCS-1:0][FLIT_W-1:0] first_flit;

  // Slots, each VC keeping one for itself
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] slot_vc;
  logic [SLOTS-1:0] slot_freed;
  logic slot_free_any;
  logic [SLOT_W-1:0] slot_free;
  logic [N_VCS-1:0][USE_W-1:0] slot_used;
  logic [USE_W-1:0] free_count;
  logic [N_VCS-1:0] can_take;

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

  always_comb begin
    slot_used  = '0;
    free_count = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_busy[i]) slot_used[slot_vc[i]] = slot_used[slot_vc[i]] + 1'b1;
      else free_count = free_count + 1'b1;
    end
    for (int v = 0; v < N_VCS; v++) begin
      can_take[v] = slot_free_any && ((free_count > USE_W'(1)) || (slot_used[1-v] != '0));
    end
  end

  // Flit decode
  logic [PTR_W-1:0] last;
  logic [FRAME_FLITS_W-1:0] index;
  logic [FRAME_FLITS_W-1:0] word_flits;
  logic [FRAME_FLITS_W-1:0] base;
  logic last_ready;
  logic full;
  logic merge;
  logic push;
  logic push_drop;
  logic push_slotted;
  logic [N_VCS-1:0] queued;
  logic extend;
  logic closing;
  logic cut;
  logic word_slotted;
  logic hdr_now;
  logic [1:0] opd_now;
  logic [1:0][FLIT_W-1:0] opd_flit;
  logic [N_LINKS:0][31:0] crc_chain;
  logic [31:0] crc_before_last;
  logic [31:0] crc_next;
  logic crc_ok;
  logic [N_VCS-1:0] open_next;

  always_comb begin
    // Entries from the head up to wait_ptr are settled, the rest wait
    for (int v = 0; v < N_VCS; v++) queued[v] = (settled[v] != count[v]);

    last = tail_ptr[vc_q] - 1'b1;
    index = entry_flits[vc_q][last];
    word_flits = FRAME_FLITS_W'(flits_q) + 1'b1;
    last_ready = (entry_state[vc_q][last] == ENTRY_READY);
    full = (count[vc_q] == CNT_W'(DEPTH));

    // A full queue always ends in a dropped entry, which takes further frames as one run. A frame
    // that finds older frames of its buffer still waiting waits behind them.
    merge = valid_q && sop_q && full;
    push = valid_q && sop_q && !full;
    push_drop = push && (count[vc_q] == CNT_W'(DEPTH - 1));
    push_slotted = push && !push_drop && can_take[vc_q] && !queued[vc_q];
    extend = valid_q && !sop_q && open[vc_q];
    closing = valid_q && eop_q && (sop_q || open[vc_q]);
    cut = push && open[vc_q];

    for (int v = 0; v < N_VCS; v++) begin
      count_next[v]   = count[v] + CNT_W'(push && (vc_q == 1'(v))) - CNT_W'(pop[v]);
      older_queued[v] = (older[v] != '0);
    end

    // Header and operands by their place in the frame
    base = sop_q ? '0 : index;
    word_slotted = push_slotted || (extend && last_ready);
    hdr_now = word_slotted && (base <= FRAME_FLITS_W'(1)) && (base + word_flits > FRAME_FLITS_W'(1));
    for (int k = 0; k < 2; k++) begin
      logic [FRAME_FLITS_W-1:0] at;
      at = FRAME_FLITS_W'(HDR_FLITS + k);
      opd_now[k] = word_slotted && (base <= at) && (base + word_flits > at);
      opd_flit[k] = data_q[2'(at-base)];
    end

    // The CRC runs over every flit but the trailer
    begin
      logic [31:0] c;
      c = sop_q ? CRC_INIT : crc;
      for (int i = 0; i < N_LINKS; i++) begin
        logic [FLIT_W-1:0] d;
        d = data_q[i];
        if (i == 0 && sop_q) d[HDR_CMARK_BIT] = 1'b0;
        crc_chain[i] = c;
        c = crc32_step128(c, d);
      end
      crc_chain[N_LINKS] = c;
    end
    crc_next = crc_chain[3'(flits_q)+3'd1];
    crc_before_last = (flits_q == '0) ? crc : crc_chain[flits_q];
    crc_ok = (~crc_before_last == data_q[flits_q][31:0]);

    open_next = open;
    if (valid_q) begin
      if (sop_q) open_next[vc_q] = !eop_q;
      else if (open[vc_q] && eop_q) open_next[vc_q] = 1'b0;
    end
  end

  // Read-back of waiting frames, one at a time. The slot is taken once the frame has closed.
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_ASK,
    FETCH_WAIT
  } fetch_e;

  fetch_e fetch_state;
  logic [PTR_W-1:0] fetch_ptr;
  logic [SLOT_W-1:0] fetch_slot;
  logic [N_VCS-1:0] skip;
  logic [N_VCS-1:0] ripe;
  logic fetch_go;
  logic fetch_pick;
  logic fetch_prefer;

  // Read only by the bound checker: the first waiting entry is never slotted
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_VCS-1:0] waiting_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      waiting_ready[v] = queued[v] && (entry_state[v][wait_ptr[v]] == ENTRY_READY);
      skip[v] = queued[v] && (entry_state[v][wait_ptr[v]] == ENTRY_DROP);
      ripe[v] = queued[v] && (entry_state[v][wait_ptr[v]] == ENTRY_WAIT) &&
          entry_closed[v][wait_ptr[v]] && can_take[v];
    end
    fetch_go   = (fetch_state == FETCH_IDLE) && !push_slotted && (ripe != '0);
    fetch_pick = (ripe[1] && (fetch_prefer || !ripe[0])) ? 1'b1 : 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      wait_ptr <= '0;
      count <= '0;
      older <= '0;
      settled <= '0;
      open <= '0;
      broken <= '0;
      ending <= '0;
      slot_busy <= '0;
      crc <= CRC_INIT;
      fetch_state <= FETCH_IDLE;
      fetch_prefer <= 1'b0;
    end else begin
      for (int v = 0; v < N_VCS; v++) begin
        logic pushed;
        pushed = push && (vc_q == 1'(v));
        if (pop[v]) head_ptr[v] <= head_ptr[v] + 1'b1;
        if (pushed) tail_ptr[v] <= tail_ptr[v] + 1'b1;
        count[v] <= count_next[v];

        // Every frame queued now leaves before the chain hold ends
        if (regroup) older[v] <= count_next[v];
        else if (pop[v] && (older[v] != '0)) older[v] <= older[v] - 1'b1;

        // Frames that got a slot at their sop leave nothing waiting
        if (pushed && push_slotted) begin
          wait_ptr[v] <= tail_ptr[v] + 1'b1;
          settled[v]  <= settled[v] + 1'b1 - CNT_W'(pop[v]);
        end else if (skip[v] || (fetch_go && fetch_pick == 1'(v))) begin
          wait_ptr[v] <= wait_ptr[v] + 1'b1;
          settled[v]  <= settled[v] + 1'b1 - CNT_W'(pop[v]);
        end else begin
          settled[v] <= settled[v] - CNT_W'(pop[v]);
        end
      end

      // A cut closes the frames open after this cycle's flits
      open <= cut_q ? '0 : open_next;
      if (valid_q) begin
        if (sop_q) begin
          broken[vc_q] <= 1'b0;
          first_flit[vc_q] <= data_q[0];
        end

        // The other VC's open frame lost its place in the link CRC
        if (open[!vc_q]) broken[!vc_q] <= 1'b1;
        crc <= crc_next;
      end

      ending <= closing ? N_VCS'(1) << vc_q : '0;

      slot_busy <= (slot_busy & ~slot_freed) | (push_slotted ? SLOTS'(1) << slot_free : '0) |
          (fetch_go ? SLOTS'(1) << slot_free : '0);

      unique case (fetch_state)
        FETCH_IDLE: if (fetch_go) fetch_state <= FETCH_ASK;
        FETCH_ASK: if (fetch_take) fetch_state <= FETCH_WAIT;
        default: if (late_valid) fetch_state <= FETCH_IDLE;
      endcase
      if (fetch_go) fetch_prefer <= !fetch_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (push_slotted) slot_vc[slot_free] <= vc_q;
    if (fetch_go) begin
      slot_vc[slot_free] <= fetch_pick;
      fetch_slot <= slot_free;
      fetch_ptr <= wait_ptr[fetch_pick];
      fetch_vc <= fetch_pick;
      fetch_addr <= entry_start[fetch_pick][wait_ptr[fetch_pick]];
    end
  end

  assign fetch_valid = (fetch_state == FETCH_ASK);

  always_ff @(posedge clk) begin
    if (push) begin
      entry_state[vc_q][tail_ptr[vc_q]] <= push_drop ? ENTRY_DROP :
          push_slotted ? ENTRY_READY : ENTRY_WAIT;
      entry_slot[vc_q][tail_ptr[vc_q]] <= slot_free;
      entry_start[vc_q][tail_ptr[vc_q]] <= addr_q;
      entry_flits[vc_q][tail_ptr[vc_q]] <= word_flits;
      entry_width[vc_q][tail_ptr[vc_q]] <= width_q;
      entry_closed[vc_q][tail_ptr[vc_q]] <= eop_q;
      entry_ended[vc_q][tail_ptr[vc_q]] <= eop_q;
      entry_crc_ok[vc_q][tail_ptr[vc_q]] <= crc_ok;
      entry_broken[vc_q][tail_ptr[vc_q]] <= 1'b0;
    end
    if (cut) entry_closed[vc_q][last] <= 1'b1;
    if (merge || extend) begin
      entry_flits[vc_q][last] <= index + word_flits;
    end
    if (extend && eop_q) begin
      entry_closed[vc_q][last] <= 1'b1;
      entry_ended[vc_q][last]  <= 1'b1;
      entry_crc_ok[vc_q][last] <= crc_ok;
      entry_broken[vc_q][last] <= broken[vc_q];
    end

    for (int v = 0; v < N_VCS; v++) begin
      if (cut_q && open_next[v]) begin
        entry_closed[v][(push&&(vc_q==1'(v)))?tail_ptr[v] : PTR_W'(tail_ptr[v]-1'b1)] <= 1'b1;
      end
    end

    // The entry counts as slotted from the cycle the slot table holds its frame
    if (late_valid) begin
      entry_state[late_vc][fetch_ptr] <= ENTRY_READY;
      entry_slot[late_vc][fetch_ptr]  <= late_slot;
    end
  end

  // Slots come back when their entry leaves the queue
  always_comb begin
    slot_freed = '0;
    for (int v = 0; v < N_VCS; v++) begin
      if (pop[v] && (entry_state[v][head_ptr[v]] == ENTRY_READY)) begin
        slot_freed[entry_slot[v][head_ptr[v]]] = 1'b1;
      end
    end
  end

  // Events towards the slot table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_valid <= 1'b0;
      hdr_valid <= 1'b0;
      opd_valid <= '0;
      end_valid <= 1'b0;
      late_valid <= 1'b0;
      ev_busy <= 1'b0;
    end else begin
      new_valid <= push_slotted;
      hdr_valid <= hdr_now;
      opd_valid <= opd_now;
      end_valid <= closing && (sop_q ? push_slotted : last_ready);
      late_valid <= fetch_data_valid && (fetch_state == FETCH_WAIT);
      ev_busy <= merge || push_drop;
    end
  end

  always_ff @(posedge clk) begin
    new_slot <= slot_free;
    hdr_slot <= sop_q ? slot_free : entry_slot[vc_q][last];
    hdr_vc <= vc_q;
    hdr <= sop_q ? qh_hdr_t'({data_q[1], data_q[0]}) : qh_hdr_t'({data_q[0], first_flit[vc_q]});
    hdr_width <= sop_q ? width_q : entry_width[vc_q][last];
    opd_slot <= sop_q ? slot_free : entry_slot[vc_q][last];
    opd_data <= opd_flit;

    end_slot <= sop_q ? slot_free : entry_slot[vc_q][last];
    end_crc_ok <= crc_ok;
    end_broken <= !sop_q && broken[vc_q];
    end_flits <= sop_q ? word_flits : index + word_flits;

    late_slot <= fetch_slot;
    late_vc <= fetch_vc;
    late_hdr <= qh_hdr_t'(fetch_data[2*FLIT_W-1:0]);
    late_operands <= fetch_data[4*FLIT_W-1:2*FLIT_W];
    late_width <= entry_width[fetch_vc][fetch_ptr];
    late_hdr_in <= (entry_flits[fetch_vc][fetch_ptr] >= FRAME_FLITS_W'(HDR_FLITS));
    late_ended <= entry_ended[fetch_vc][fetch_ptr];
    late_crc_ok <= entry_crc_ok[fetch_vc][fetch_ptr];
    late_broken <= entry_broken[fetch_vc][fetch_ptr];
    late_flits <= entry_flits[fetch_vc][fetch_ptr];
  end

  // Queue heads. A waiting frame is not a head yet.
  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      logic [PTR_W-1:0] h;
      logic tail_is_head;
      h = head_ptr[v];
      tail_is_head = (PTR_W'(tail_ptr[v] - 1'b1) == h);
      head_valid[v] = (count[v] != '0) && (entry_state[v][h] != ENTRY_WAIT);
      // Held back for the cycle in which its end reaches the slot table
      head_closed[v] = !((open[v] || ending[v]) && tail_is_head);
      head_slotted[v] = (entry_state[v][h] == ENTRY_READY);
      head_slot[v] = entry_slot[v][h];
      head_start[v] = entry_start[v][h];
      head_flits[v] = entry_flits[v][h];
    end
  end

endmodule
