// Payload reads of qh_tx. Translated segments are cut into bursts at 1 KB host boundaries, so no
// burst is longer than 16 beats or crosses 4 KB, and each burst takes one of 32 tags whose table
// entry tells where its bytes belong in the packet. Read data is never held up, because a burst
// is issued only once every chunk it lands in has been claimed. Segments of a packet still
// claiming its chunks queue apart from those of packets that hold all of theirs, and the older
// head goes first, but a head that waits for chunks never holds up the other queue.
module qh_tx_fetch
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Segments, on the claim queue while their slot is claiming
    input  logic                                  seg_valid,
    input  qh_tx_seg_t                            seg_data,
    input  logic                                  seg_claim,
    output logic       [SEG_CNT_W-1:0]            seg_count,
    output logic                                  claim_in_ready,
    input  logic       [    SLOTS-1:0][SLOTS-1:0] slot_older,

    // Packet still claiming its chunks
    input  logic                claim_active,
    input  logic [  SLOT_W-1:0] claim_slot,
    input  logic [NCHUNK_W-1:0] claim_count,
    output logic                seg_in_ready,

    // Host reads
    output logic                    ar_valid,
    input  logic                    ar_ready,
    output logic [      AXI_AW-1:0] ar_addr,
    output logic [    AXI_LENW-1:0] ar_len,
    output logic [CLIENT_TAG_W-1:0] ar_tag,
    input  logic                    r_valid,
    input  logic [      AXI_DW-1:0] r_data,
    input  logic [             1:0] r_resp,
    input  logic                    r_last,
    // Only WQE_TAG and tags below 32 are issued
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CLIENT_TAG_W-1:0] r_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // WQE reads for resends, one beat each, tagged apart from payload bursts
    input  logic              wqe_ar_valid,
    output logic              wqe_ar_ready,
    input  logic [AXI_AW-1:0] wqe_ar_addr,
    output logic              wqe_r_valid,
    output logic [AXI_DW-1:0] wqe_r_data,
    output logic              wqe_r_err,

    // Inline window copy: the window arrives one cycle after win_go and takes the beat path in a
    // cycle without a host beat. New bursts wait while a copy is pending, so it is not starved.
    output logic                      win_ok,
    input  logic                      win_go,
    input  logic [        SLOT_W-1:0] win_slot,
    input  logic [               6:0] win_len,
    input  logic [INLINE_BYTES*8-1:0] win_data,
    input  logic                      win_wait,
    // Operand bytes of a read or atomic request take the same path
    input  logic                      win_from_window,
    input  logic [      AXI_DW/2-1:0] win_operands,

    // One more burst than segments for a slot
    output logic              extra_valid,
    output logic [SLOT_W-1:0] extra_slot,

    // Beats for the realigner
    output logic                     beat_valid,
    output logic        [SLOT_W-1:0] beat_slot,
    output logic signed [      13:0] beat_base,
    output logic        [       6:0] beat_lo,
    output logic        [       6:0] beat_hi,
    output logic        [AXI_DW-1:0] beat_data,
    output logic                     beat_err,
    output logic                     beat_last,

    output logic [BURSTS-1:0] burst_busy
);

  // Segment queues
  localparam int unsigned QUEUES = 2;
  localparam int unsigned Q_READY = 0;
  localparam int unsigned Q_CLAIM = 1;
  localparam int unsigned CLAIM_SEG_DEPTH = 4;
  localparam int unsigned CLAIM_CNT_W = 3;

  logic [QUEUES-1:0] q_valid;
  logic [QUEUES-1:0] q_pop;
  qh_tx_seg_t [QUEUES-1:0] q_head;

  qh_fifo #(
      .WIDTH($bits(qh_tx_seg_t)),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid && !seg_claim),
      .in_ready (seg_in_ready),
      .in_data  (seg_data),
      .out_valid(q_valid[Q_READY]),
      .out_ready(q_pop[Q_READY]),
      .out_data (q_head[Q_READY]),
      .count    (seg_count)
  );

  // The level of the claim queue is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CLAIM_CNT_W-1:0] claim_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH($bits(qh_tx_seg_t)),
      .DEPTH(CLAIM_SEG_DEPTH)
  ) u_claim_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seg_valid && seg_claim),
      .in_ready (claim_in_ready),
      .in_data  (seg_data),
      .out_valid(q_valid[Q_CLAIM]),
      .out_ready(q_pop[Q_CLAIM]),
      .out_data (q_head[Q_CLAIM]),
      .count    (claim_q_count)
  );

  // Burst table
  logic [SLOT_W-1:0] tab_slot[BURSTS];
  logic [PLEN_W-1:0] tab_off[BURSTS];
  logic [5:0] tab_addr_lo[BURSTS];
  logic [6:0] tab_end_lo[BURSTS];
  logic [3:0] tab_beat[BURSTS];
  logic [BURSTS-1:0] tab_err;

  // Next burst of each queue head
  logic [QUEUES-1:0][PLEN_W-1:0] consumed;
  logic [QUEUES-1:0][AXI_AW-1:0] q_addr;
  logic [QUEUES-1:0][BURST_BYTES_W-1:0] q_bytes;
  logic [QUEUES-1:0][BURST_BYTES_W:0] q_end;
  logic [QUEUES-1:0] q_final;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic [PLEN_W-1:0] remaining;
      logic [BURST_BYTES_W-1:0] to_boundary;
      q_addr[q] = q_head[q].paddr + AXI_AW'(consumed[q]);
      remaining = q_head[q].seg_len - consumed[q];
      to_boundary = BURST_BYTES_W'(BURST_BYTES) - BURST_BYTES_W'(q_addr[q][9:0]);
      q_bytes[q] = (32'(remaining) < 32'(to_boundary)) ? BURST_BYTES_W'(remaining) : to_boundary;
      q_end[q] = (BURST_BYTES_W + 1)'(q_addr[q][5:0]) + (BURST_BYTES_W + 1)'(q_bytes[q]) - 1'b1;
      q_final[q] = (32'(q_bytes[q]) == 32'(remaining));
    end
  end

  // A burst of the claim queue waits until every chunk it writes has been claimed. Segments of
  // the ready queue belong to slots whose claim is done.
  logic [PLEN_W:0] claim_pkt_end;
  logic [NCHUNK_W-1:0] claim_chunks;
  logic [QUEUES-1:0] q_go;

  assign claim_pkt_end = (PLEN_W + 1)'(q_head[Q_CLAIM].pkt_off) +
      (PLEN_W + 1)'(consumed[Q_CLAIM]) + (PLEN_W + 1)'(q_bytes[Q_CLAIM]);
  assign claim_chunks = NCHUNK_W'((32'(claim_pkt_end) + 255) >> 8);
  assign q_go[Q_READY] = q_valid[Q_READY];
  assign q_go[Q_CLAIM] = q_valid[Q_CLAIM] &&
      (!claim_active || (claim_slot != q_head[Q_CLAIM].slot) || (claim_chunks <= claim_count));

  // The older slot goes first when both heads may go
  logic claim_older;
  logic pick;
  logic [SLOT_W-1:0] head_slot;
  logic [PLEN_W-1:0] head_off;
  logic [AXI_AW-1:0] cur_addr;
  logic [BURST_BYTES_W:0] burst_end;
  logic burst_final;
  logic [BURST_W-1:0] free_tag;
  logic tag_avail;
  logic burst_load;

  assign claim_older = slot_older[q_head[Q_CLAIM].slot][q_head[Q_READY].slot];
  assign pick = q_go[Q_CLAIM] && (!q_go[Q_READY] || claim_older);
  assign head_slot = q_head[pick].slot;
  assign head_off = q_head[pick].pkt_off;
  assign cur_addr = q_addr[pick];
  assign burst_end = q_end[pick];
  assign burst_final = q_final[pick];

  always_comb begin
    free_tag = '0;
    for (int t = BURSTS - 1; t >= 0; t--) begin
      if (!burst_busy[t]) free_tag = BURST_W'(t);
    end
  end

  assign tag_avail = !(&burst_busy);
  assign wqe_ar_ready = !ar_valid || ar_ready;
  assign burst_load = !wqe_ar_valid && (|q_go) && tag_avail && (!ar_valid || ar_ready) && !win_wait;
  assign q_pop[Q_READY] = burst_load && !pick && burst_final;
  assign q_pop[Q_CLAIM] = burst_load && pick && burst_final;
  assign extra_valid = burst_load && !burst_final;
  assign extra_slot = head_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      consumed <= '0;
    end else begin
      if (burst_load || (wqe_ar_valid && wqe_ar_ready)) ar_valid <= 1'b1;
      else if (ar_ready) ar_valid <= 1'b0;
      if (burst_load) consumed[pick] <= burst_final ? '0 : consumed[pick] + PLEN_W'(q_bytes[pick]);
    end
  end

  always_ff @(posedge clk) begin
    if (wqe_ar_valid && wqe_ar_ready) begin
      ar_addr <= wqe_ar_addr;
      ar_len  <= '0;
      ar_tag  <= WQE_TAG;
    end else if (burst_load) begin
      ar_addr <= {cur_addr[AXI_AW-1:6], 6'b0};
      ar_len  <= AXI_LENW'(burst_end >> 6);
      ar_tag  <= CLIENT_TAG_W'(free_tag);
    end
  end

  // Beat capture
  logic r0_valid;
  logic [AXI_DW-1:0] r0_data;
  logic [BURST_W-1:0] r0_tag;
  logic r0_err;
  logic r0_last;

  logic r_is_wqe;
  assign r_is_wqe = r_tag[CLIENT_TAG_W-1];

  // Window copy in the cycle after its read
  logic win_q;
  logic [SLOT_W-1:0] win_q_slot;
  logic [6:0] win_q_len;
  logic win_q_window;
  logic [AXI_DW/2-1:0] win_q_operands;

  assign win_ok = !(r_valid && !r_is_wqe);

  always_ff @(posedge clk) begin
    if (!rst_n) win_q <= 1'b0;
    else win_q <= win_go;
  end

  always_ff @(posedge clk) begin
    if (win_go) begin
      win_q_slot <= win_slot;
      win_q_len <= win_len;
      win_q_window <= win_from_window;
      win_q_operands <= win_operands;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r0_valid <= 1'b0;
      wqe_r_valid <= 1'b0;
    end else begin
      r0_valid <= r_valid && !r_is_wqe;
      wqe_r_valid <= r_valid && r_is_wqe;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_is_wqe) begin
      wqe_r_data <= r_data;
      wqe_r_err  <= (r_resp != AXI_OKAY);
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && !r_is_wqe) begin
      r0_data <= r_data;
      r0_tag  <= BURST_W'(r_tag);
      r0_err  <= (r_resp != AXI_OKAY);
      r0_last <= r_last;
    end
  end

  // Placement of the beat within its packet
  logic [3:0] r0_beat;
  logic [5:0] r0_addr_lo;

  assign r0_beat = tab_beat[r0_tag];
  assign r0_addr_lo = tab_addr_lo[r0_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) beat_valid <= 1'b0;
    else beat_valid <= r0_valid || win_q;
  end

  always_ff @(posedge clk) begin
    if (win_q) begin
      beat_slot <= win_q_slot;
      beat_base <= '0;
      beat_lo   <= '0;
      beat_hi   <= win_q_len;
      beat_data <= win_q_window ? win_data : AXI_DW'(win_q_operands);
      beat_err  <= 1'b0;
      beat_last <= 1'b1;
    end else if (r0_valid) begin
      beat_slot <= tab_slot[r0_tag];
      beat_base <= 14'(tab_off[r0_tag]) - 14'(r0_addr_lo) + 14'({r0_beat, 6'b0});
      beat_lo   <= (r0_beat == '0) ? 7'(r0_addr_lo) : 7'd0;
      beat_hi   <= r0_last ? tab_end_lo[r0_tag] : 7'd64;
      beat_data <= r0_data;
      beat_err  <= r0_err || tab_err[r0_tag];
      beat_last <= r0_last;
    end
  end

  // Table updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_busy <= '0;
    end else begin
      if (burst_load) burst_busy[free_tag] <= 1'b1;
      if (r0_valid && r0_last) burst_busy[r0_tag] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      tab_slot[free_tag] <= head_slot;
      tab_off[free_tag] <= head_off + consumed[pick];
      tab_addr_lo[free_tag] <= cur_addr[5:0];
      tab_end_lo[free_tag] <= 7'(burst_end[5:0]) + 7'd1;
      tab_beat[free_tag] <= '0;
      tab_err[free_tag] <= 1'b0;
    end
    if (r0_valid) begin
      tab_beat[r0_tag] <= r0_beat + 1'b1;
      if (r0_err) tab_err[r0_tag] <= 1'b1;
    end
  end

endmodule
