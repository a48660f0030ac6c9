// Launch pipeline of qh_tx. A frame is chosen (acknowledgments first, then resends, then the
// oldest ready packet), granted a path by qh_link, recorded as sent by qh_rel through its chain
// request, and started on the granted path's stream with its header. Up to four packets wait for
// their chain answers, which come back in request order. A path takes the next frame only in the
// last flits of the one going out, so that a packet goes to a path that frees soon, and holds at
// most two frames between grant and trailer. A frame none of whose paths is up leaves the
// request stage. A packet goes back to its slot, and an acknowledgment widens its request to
// every enabled path.
module qh_tx_launch
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [ NODE_W-1:0] node_id,
    input logic [N_PATHS-1:0] path_enable,
    input logic [        1:0] path_width_log2,
    input logic               running,

    // Acknowledgment requests
    input  logic                    ack_valid,
    output logic                    ack_ready,
    input  qh_tx_ack_t              ack_fields,
    input  logic                    ack_sprayed,
    input  logic       [PATH_W-1:0] ack_path,

    // Ready packets
    input  logic                    cand_valid,
    input  logic       [SLOT_W-1:0] cand_slot,
    output logic                    take_valid,
    output logic       [SLOT_W-1:0] take_slot,
    input  qh_tx_pkt_t              pkt_table [SLOTS],

    // Path grant
    output logic                     req_valid,
    input  logic                     req_ready,
    output logic                     req_vc,
    output logic [      N_PATHS-1:0] req_paths,
    output logic [FRAME_FLITS_W-1:0] req_flits,
    input  logic [       PATH_W-1:0] gnt_path,
    output logic                     grant_valid,
    output logic [       SLOT_W-1:0] grant_slot,

    // Packet given back to its slot, as no path of its request is up
    output logic              return_valid,
    output logic [SLOT_W-1:0] return_slot,

    // Chain
    output logic                 chain_valid,
    input  logic                 chain_ready,
    output logic [CTX_IDX_W-1:0] chain_idx,
    output logic [    PSN_W-1:0] chain_psn,
    output logic [   PATH_W-1:0] chain_path,
    output logic                 chain_vc,
    output logic                 chain_retrans,
    input  logic                 chain_resp_valid,
    input  logic                 chain_resp_has,
    input  logic [  CHAIN_W-1:0] chain_resp_dist,

    // Long pin of a message whose last packet has been chained
    output logic                 pin_push,
    output logic [CTX_IDX_W-1:0] pin_idx,

    // Frame starts
    input  logic    [      N_PATHS-1:0] path_up,
    input  logic    [      N_PATHS-1:0] stream_active,
    input  logic    [      N_PATHS-1:0] stream_waiting,
    input  logic    [      N_PATHS-1:0] stream_ending,
    output logic    [      N_PATHS-1:0] open_paths,
    output logic    [      N_PATHS-1:0] usable_paths,
    output logic    [      N_PATHS-1:0] start_valid,
    output qh_hdr_t                     start_hdr,
    output logic    [       SLOT_W-1:0] start_slot,
    output logic    [       PLEN_W-1:0] start_len,
    output logic    [FRAME_FLITS_W-1:0] start_flits,
    output logic                        start_vc,

    // Zero-length packets leave their slot at the start
    output logic              free_valid,
    output logic [SLOT_W-1:0] free_slot,

    // End of a response job
    output logic                   rsp_end_valid,
    output logic [RSP_ENTRY_W-1:0] rsp_end_entry,
    output logic                   rsp_end_failed,
    output logic [      PSN_W-1:0] rsp_end_psn,
    output logic                   rsp_end_retrans,

    output logic ev_pkt,
    output logic ev_ack,
    output logic ev_rtx,
    output logic chain_fifo_ready
);

  typedef struct packed {
    logic                     is_ack;
    logic [SLOT_W-1:0]        slot;
    qh_tx_ack_t               ack;
    logic [PATH_W-1:0]        path;
    logic [FRAME_FLITS_W-1:0] flits;
    logic                     vc;
  } launch_t;

  typedef struct packed {
    logic               has;
    logic [CHAIN_W-1:0] distance;
  } chain_t;

  localparam int unsigned PEND_DEPTH = 4;

  // Selection and path request
  launch_t l0;
  logic l0_valid;
  logic l1_valid;
  launch_t l1;
  logic req_done;
  logic l0_open;
  logic l0_reachable;
  logic l0_single;
  logic [PATH_W-1:0] ack_path_now;
  logic [PATH_W-1:0] cand_path_now;
  logic ack_path_up;
  logic [FRAME_FLITS_W-1:0] pad_mask;

  // A path of the request can vanish while it waits, at a grouping switch or when a link goes
  // down. The request is then dropped instead of held, because nothing behind it could launch
  // until that path came back.
  assign l0_reachable = |(req_paths & path_up);
  assign req_valid = l0_valid && !l1_valid && l0_reachable;
  assign req_done = req_valid && req_ready;
  assign return_valid = l0_valid && !l0.is_ack && !l0_reachable;
  assign return_slot = l0.slot;
  assign l0_open = !l0_valid || req_done || return_valid;
  assign ack_ready = l0_open && running && rst_n;
  assign take_valid = l0_open && running && !ack_valid && cand_valid;
  assign take_slot = cand_slot;

  assign grant_valid = req_done && !l0.is_ack;
  assign grant_slot = l0.slot;
  assign req_vc = l0.vc;
  assign req_flits = l0.flits;
  assign pad_mask = FRAME_FLITS_W'((1 << path_width_log2) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l0_valid <= 1'b0;
    end else if (l0_open) begin
      l0_valid <= running && (ack_valid || cand_valid);
    end
  end

  // Acknowledgments of a pinned connection whose path is not up go on any enabled path
  assign ack_path_now  = pinned_path(ack_path, path_width_log2);
  assign cand_path_now = pinned_path(pkt_table[cand_slot].path, path_width_log2);
  assign ack_path_up   = path_up[ack_path_now];

  always_ff @(posedge clk) begin
    if (ack_valid && ack_ready) begin
      l0.is_ack <= 1'b1;
      l0.slot <= '0;
      l0.ack <= ack_fields;
      l0.path <= '0;
      l0.flits <= frame_flits('0, 2'd0);
      l0.vc <= 1'b1;
      req_paths <= (ack_sprayed || !ack_path_up) ? path_enable : N_PATHS'(1) << ack_path_now;
      l0_single <= !(ack_sprayed || !ack_path_up);
    end else if (take_valid) begin
      l0.is_ack <= 1'b0;
      l0.slot <= cand_slot;
      l0.ack <= '0;
      l0.path <= '0;
      l0.flits <= frame_flits(pkt_table[cand_slot].len, 2'd0);
      l0.vc <= pkt_table[cand_slot].response;
      req_paths <= pkt_table[cand_slot].sprayed ? path_enable : N_PATHS'(1) << cand_path_now;
      l0_single <= !pkt_table[cand_slot].sprayed;
    end else if (l0_valid && l0.is_ack && !l0_reachable) begin
      req_paths <= path_enable;
      l0_single <= 1'b0;
    end
  end

  // Chain request
  logic pend_in_ready;
  logic l1_move;
  logic chain_done;

  assign chain_valid = l1_valid && !l1.is_ack && pend_in_ready;
  assign chain_done = chain_valid && chain_ready;
  assign l1_move = l1_valid && (l1.is_ack ? pend_in_ready : chain_done);
  assign chain_idx = pkt_table[l1.slot].idx;
  assign chain_psn = pkt_table[l1.slot].psn;
  assign chain_path = l1.path;
  assign chain_vc = pkt_table[l1.slot].response ? 1'(VC_RSP) : 1'(VC_REQ);
  assign chain_retrans = pkt_table[l1.slot].retrans;
  assign pin_push = chain_done && pkt_table[l1.slot].last && !pkt_table[l1.slot].retrans &&
      !pkt_table[l1.slot].response;
  assign pin_idx = pkt_table[l1.slot].idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
    end else if (req_done) begin
      l1_valid <= 1'b1;
    end else if (l1_move) begin
      l1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_done) begin
      l1 <= l0;
      l1.path <= gnt_path;
      // Padded for the grouping of the grant, and again by the stream if an init ends it first
      l1.flits <= (l0.flits + pad_mask) & ~pad_mask;
    end
  end

  // Waiting for chain answers
  launch_t head;
  chain_t chain_head;
  chain_t chain_in;
  logic head_valid;
  logic chain_head_valid;
  logic go;

  // Both queues are bounded by the four launch entries; only the checker reads their counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] pend_count;
  logic [2:0] chain_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chain_in.has = chain_resp_has;
  assign chain_in.distance = chain_resp_dist;

  qh_fifo #(
      .WIDTH($bits(launch_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l1_move),
      .in_ready (pend_in_ready),
      .in_data  (l1),
      .out_valid(head_valid),
      .out_ready(go),
      .out_data (head),
      .count    (pend_count)
  );

  qh_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(PEND_DEPTH)
  ) u_chain (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_resp_valid),
      .in_ready (chain_fifo_ready),
      .in_data  (chain_in),
      .out_valid(chain_head_valid),
      .out_ready(go && !head.is_ack),
      .out_data (chain_head),
      .count    (chain_count)
  );

  assign go = head_valid && (head.is_ack || chain_head_valid) && !stream_waiting[head.path];

  // Frames granted and not yet started, per path
  logic [N_PATHS-1:0][1:0] granted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        logic add;
        add = req_done && (gnt_path == PATH_W'(p));
        granted[p] <= granted[p] + 2'(add) - 2'(start_valid[p]);
      end
    end
  end

  // Open paths
  // A path with a granted frame that has not started stays closed even while its stream is idle.
  // That frame would close it again as soon as it started, so a packet taken for the path in
  // between held the request register until the frame's last flits.
  always_comb begin
    for (int p = 0; p < N_PATHS; p++) begin
      open_paths[p] = path_up[p] && (granted[p] == '0) && !stream_waiting[p] &&
          (!stream_active[p] || stream_ending[p]);
    end
  end

  // The grant counts in the cycle after it, so the pick does not see the path of a single-path
  // request close. That path is kept from the pick while the request is up, because a packet
  // bound to it taken in the grant cycle would wait a whole frame.
  assign usable_paths = open_paths & ~(req_valid && l0_single ? req_paths : '0);

  // Header

  always_comb begin
    start_hdr = '0;
    start_hdr.path = head.path;
    start_hdr.src_node = node_id;
    if (head.is_ack) begin
      start_hdr.opcode = OP_ACK;
      start_hdr.flags.nak = head.ack.nak;
      start_hdr.dst_node = head.ack.peer_node;
      start_hdr.src_conn = head.ack.conn;
      start_hdr.dst_conn = head.ack.peer_conn;
      start_hdr.psn = head.ack.cum_psn;
      start_hdr.aux = head.ack.aux;
      // Header bit 14 is rack, which puts resp_epsn in the low roffset bits, and bit 15 is nak_rsp
      start_hdr.flags.reserved = {head.ack.nak_rsp, head.ack.rack};
      start_hdr.roffset = head.ack.rack ? ROFF_W'(head.ack.resp_epsn) : '0;
    end else begin
      start_hdr.opcode = (pkt_table[head.slot].operands || pkt_table[head.slot].response) ?
          pkt_table[head.slot].opcode :
          pkt_table[head.slot].send ? OP_SEND :
          pkt_table[head.slot].notify ? OP_WRITE_NOTIFY : OP_WRITE;
      start_hdr.flags.first = pkt_table[head.slot].first;
      start_hdr.flags.last = pkt_table[head.slot].last;
      start_hdr.flags.retrans = pkt_table[head.slot].retrans;
      start_hdr.flags.nak = pkt_table[head.slot].nak;
      start_hdr.flags.chain_valid = chain_head.has;
      start_hdr.chain = chain_head.has ? chain_head.distance : '0;
      start_hdr.dst_node = pkt_table[head.slot].peer_node;
      start_hdr.src_conn = pkt_table[head.slot].conn;
      start_hdr.dst_conn = pkt_table[head.slot].peer_conn;
      start_hdr.psn = pkt_table[head.slot].psn;
      start_hdr.len = pkt_table[head.slot].len;
      start_hdr.aux = (pkt_table[head.slot].notify || pkt_table[head.slot].operands ||
                       pkt_table[head.slot].response || pkt_table[head.slot].send) ?
          pkt_table[head.slot].imm : '0;
      start_hdr.rkey = pkt_table[head.slot].send ? '0 : pkt_table[head.slot].rkey;
      start_hdr.roffset = pkt_table[head.slot].send ? '0 : pkt_table[head.slot].roffset;
    end
  end

  assign start_valid = go ? (N_PATHS'(1) << head.path) : '0;
  assign start_slot = head.slot;
  assign start_len = head.is_ack ? '0 : pkt_table[head.slot].len;
  assign start_flits = head.flits;
  assign start_vc = head.vc;

  assign free_valid = go && !head.is_ack && (pkt_table[head.slot].len == '0);
  assign free_slot = head.slot;

  assign rsp_end_valid = go && !head.is_ack && pkt_table[head.slot].response;
  assign rsp_end_entry = pkt_table[head.slot].entry;
  assign rsp_end_failed = pkt_table[head.slot].failed;
  assign rsp_end_psn = pkt_table[head.slot].psn;
  assign rsp_end_retrans = pkt_table[head.slot].retrans;

  assign ev_pkt = go && !head.is_ack;
  assign ev_rtx = go && !head.is_ack && pkt_table[head.slot].retrans;
  assign ev_ack = go && head.is_ack;

endmodule
