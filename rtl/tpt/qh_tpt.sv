// qh_tpt checks every request against its memory region and turns the region offset into a host
// physical address. Both request ports share one five-stage pipeline that reads the region cache
// and then the TLB. A request that misses either one parks in a slot and replays when one of four
// walks has fetched its region entry or page-list line, so later hits pass it. The replay takes the
// fetched data from the walk itself, so an eviction between fill and replay cannot starve it.
module qh_tpt
  import qh_pkg::*;
  import qh_tpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only region_base is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input qh_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic flush,
    qh_tpt_if.tpt tx_req,
    qh_tpt_if.tpt rx_req,
    qh_axi_rd_if.client rd,
    output qh_events_t ev
);

  logic running;

  // Slots
  slot_state_e slot_state[SLOTS];
  op_t slot_op[SLOTS];
  logic replay_go;
  logic [SLOT_W-1:0] replay_slot;
  logic replay_retry;
  logic retry_any;
  logic [SLOT_W-1:0] retry_next;
  logic free_found;
  logic [SLOT_W-1:0] free_slot;

  // Walks
  walk_state_e walk_state[WALKS];
  walk_kind_e walk_kind[WALKS];
  logic [REGION_IDX_W-1:0] walk_index[WALKS];
  logic [LINE_W-1:0] walk_line[WALKS];
  logic walk_half[WALKS];
  logic walk_stale[WALKS];
  logic walk_err[WALKS];
  logic [AXI_DW-1:0] walk_beat[WALKS];
  logic [WALKS-1:0] walk_ref;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WALKS-1:0] walk_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_idle_any;

  // Fill after a read beat
  logic fill_valid;
  logic [WALK_W-1:0] fill_walk;
  logic fill_enable;

  // Region cache
  logic rc_valid[RC_ENTRIES];
  logic [RC_TAG_W-1:0] rc_tag[RC_ENTRIES];
  rc_entry_t rc_rdata;
  rc_entry_t rc_wdata;
  logic rc_we;
  logic [RC_IDX_W-1:0] rc_waddr;

  // TLB
  logic tlb_valid[TLB_BANKS][TLB_SETS];
  tlb_entry_t tlb_rdata[TLB_BANKS];
  tlb_entry_t tlb_wdata[TLB_BANKS];
  logic tlb_we;
  logic [TLB_SET_W-1:0] tlb_waddr;
  logic [TLB_SET_W-1:0] tlb_raddr;

  // Ports
  logic turn_rx;
  logic can_accept;
  logic tx_accept;
  logic rx_accept;
  op_t new_op;

  // Pipeline
  logic p1_valid;
  op_t p1;
  logic p1_rc_hit;
  logic p1_fwd_region;
  logic [REGION_BITS-1:0] p1_walk_region;
  logic p2_valid;
  op_t p2;
  qh_tpt_status_e p2_status;
  rc_entry_t p2_region;
  logic p2_region_ok;
  logic p2_host_err;
  logic p3_valid;
  op_t p3;
  qh_tpt_status_e p3_status;
  logic [VA_W-1:0] p3_end;
  logic [ROFF_W-1:0] p3_length;
  logic p3_region_miss;
  logic p3_host_err;
  logic [AXI_AW-1:5] p3_region_addr;
  logic p4_valid;
  op_t p4;
  qh_tpt_status_e p4_status;
  logic p4_region_miss;
  logic p4_host_err;
  logic [AXI_AW-1:5] p4_region_addr;
  logic [AXI_AW-1:0] p4_line_addr;
  logic p4_tlb_valid;

  // Stage 5 outcome
  logic s4_respond;
  qh_tpt_status_e s4_status;
  logic [AXI_AW-1:0] s4_paddr;
  logic [PLEN_W-1:0] s4_seg_len;
  logic s4_need_walk;
  walk_kind_e s4_kind;
  logic [LINE_W-1:0] s4_line;
  logic [AXI_AW-1:0] s4_walk_addr;
  logic s4_match;
  logic [WALK_W-1:0] s4_match_walk;
  logic s4_alloc;
  logic [WALK_W-1:0] s4_alloc_walk;
  logic s4_attach;
  logic [WALK_W-1:0] s4_attach_walk;

  // Nothing is taken or asked for while reset is asserted or in the cycle it ends. The reset
  // input gates the handshakes directly because the flops only clear at the first reset edge.
  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // Slot picks
  always_comb begin
    walk_idle_any = 1'b0;
    for (int w = 0; w < WALKS; w++) begin
      if (walk_state[w] == W_IDLE) walk_idle_any = 1'b1;
    end
  end

  always_comb begin
    replay_go = 1'b0;
    replay_slot = '0;
    replay_retry = 1'b0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] s;
      s = retry_next + SLOT_W'(k);
      if (slot_state[s] == S_RETRY && walk_idle_any) begin
        replay_go = 1'b1;
        replay_slot = s;
        replay_retry = 1'b1;
      end
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state[s] == S_READY) begin
        replay_go = 1'b1;
        replay_slot = SLOT_W'(s);
        replay_retry = 1'b0;
      end
    end
  end

  always_comb begin
    retry_any = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] == S_RETRY) retry_any = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) retry_next <= '0;
    else if (replay_retry) retry_next <= replay_slot + 1'b1;
  end

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state[s] == S_FREE) begin
        free_found = 1'b1;
        free_slot  = SLOT_W'(s);
      end
    end
  end

  // Port arbitration
  assign can_accept = rst_n && running && !replay_go && free_found;
  assign tx_req.req_ready = can_accept && (!turn_rx || !rx_req.req_valid);
  assign rx_req.req_ready = can_accept && (turn_rx || !tx_req.req_valid);
  assign tx_accept = tx_req.req_valid && tx_req.req_ready;
  assign rx_accept = rx_req.req_valid && rx_req.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) turn_rx <= 1'b0;
    else if (tx_accept) turn_rx <= 1'b1;
    else if (rx_accept) turn_rx <= 1'b0;
  end

  always_comb begin
    new_op = '0;
    new_op.slot = free_slot;
    if (rx_accept) begin
      new_op.src_rx = 1'b1;
      new_op.tag = rx_req.req_tag;
      new_op.key = rx_req.req_key;
      new_op.pd = rx_req.req_pd;
      new_op.access = rx_req.req_access;
      new_op.offset = rx_req.req_offset;
      new_op.len = rx_req.req_len;
      new_op.check_only = rx_req.req_check_only;
      new_op.long_len = rx_req.req_long_len;
      new_op.align8 = rx_req.req_align8;
    end else begin
      // Only the receive side checks reads and atomics, so the transmit port's flags stay clear
      new_op.tag = tx_req.req_tag;
      new_op.key = tx_req.req_key;
      new_op.pd = tx_req.req_pd;
      new_op.access = tx_req.req_access;
      new_op.offset = tx_req.req_offset;
      new_op.len = tx_req.req_len;
    end
    if (replay_go) begin
      new_op = slot_op[replay_slot];
      new_op.retried = replay_retry;
    end
  end

  // Stage 1: region cache read
  always_ff @(posedge clk) begin
    if (!rst_n) p1_valid <= 1'b0;
    else p1_valid <= replay_go || tx_accept || rx_accept;
  end

  // Tags are sampled in the same cycle as the RAM so that a fill cannot split tag from data
  always_ff @(posedge clk) begin
    p1 <= new_op;
    p1_rc_hit <= rc_valid[new_op.key.index[RC_IDX_W-1:0]] &&
        rc_tag[new_op.key.index[RC_IDX_W-1:0]] == new_op.key.index[REGION_IDX_W-1:RC_IDX_W];
  end

  qh_ram_1r1w #(
      .WIDTH($bits(rc_entry_t)),
      .DEPTH(RC_ENTRIES)
  ) u_region_cache (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(new_op.key.index[RC_IDX_W-1:0]),
      .rd_data(rc_rdata),
      .wr_en  (rc_we),
      .wr_addr(rc_waddr),
      .wr_data(rc_wdata)
  );

  // Stage 2: pick the region from the cache or from the walk that fetched it
  assign p1_fwd_region = p1.fwd && walk_kind[p1.walk] == KIND_REGION;
  assign p1_walk_region = walk_half[p1.walk] ? walk_beat[p1.walk][2*REGION_BITS-1:REGION_BITS]
                                             : walk_beat[p1.walk][REGION_BITS-1:0];

  always_ff @(posedge clk) begin
    p2 <= p1;
    p2_region <= p1_fwd_region ? region_fields(qh_region_t'(p1_walk_region)) : rc_rdata;
    p2_region_ok <= p1_fwd_region || p1_rc_hit;
    p2_host_err <= p1_fwd_region && walk_err[p1.walk];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) p2_valid <= 1'b0;
    else p2_valid <= p1_valid;
  end

  // Stage 3: key, domain and right checks, virtual address and end of access
  always_comb begin
    p2_status = TPT_OK;
    if (!p2_region.valid || p2_region.key_tag != p2.key.tag) p2_status = TPT_KEY;
    else if (p2_region.pd != p2.pd) p2_status = TPT_PD;
    else if (p2.access == '0 || (p2.access & ~p2_region.access) != '0) p2_status = TPT_RIGHT;
  end

  always_ff @(posedge clk) begin
    p3 <= p2;
    p3_status <= TPT_OK;
    p3_region_miss <= 1'b0;
    if (!p2.checked) begin
      p3.va <= VA_W'(p2_region.fbo) + VA_W'(p2.offset);
      p3.page_list <= p2_region.page_list;
      p3_status <= p2_status;
      p3_region_miss <= !p2_region_ok;
    end
    p3_end <= VA_W'(p2.offset) + (p2.check_only ? VA_W'(p2.long_len) : VA_W'(p2.len));
    p3_length <= p2_region.length;
    p3_host_err <= p2_host_err;
    p3_region_addr <= cfg.region_base[AXI_AW-1:5] + (AXI_AW - 5)'(p2.key.index);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) p3_valid <= 1'b0;
    else p3_valid <= p2_valid;
  end

  // Stage 4: bounds, alignment, page-list line address and TLB read
  assign tlb_raddr = tlb_set(p3.va[VA_W-1:LINE_SHIFT], p3.key.index);

  always_ff @(posedge clk) begin
    p4 <= p3;
    p4_status <= p3_status;
    if (!p3.checked && p3_status == TPT_OK) begin
      if (p3_end > VA_W'(p3_length)) p4_status <= TPT_BOUNDS;
      else if (p3.align8 && p3.va[2:0] != '0) p4_status <= TPT_ALIGN;
    end
    p4_region_miss <= p3_region_miss;
    p4_host_err <= p3_host_err;
    p4_region_addr <= p3_region_addr;
    p4_line_addr <= {p3.page_list, 6'b0} + AXI_AW'({p3.va[VA_W-1:LINE_SHIFT], 6'b0});
    p4_tlb_valid <= tlb_valid[p3.va[PAGE_SHIFT+:3]][tlb_raddr];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) p4_valid <= 1'b0;
    else p4_valid <= p3_valid;
  end

  for (genvar b = 0; b < TLB_BANKS; b++) begin : g_tlb
    qh_ram_1r1w #(
        .WIDTH($bits(tlb_entry_t)),
        .DEPTH(TLB_SETS)
    ) u_bank (
        .clk    (clk),
        .rd_en  (p3_valid),
        .rd_addr(tlb_raddr),
        .rd_data(tlb_rdata[b]),
        .wr_en  (tlb_we),
        .wr_addr(tlb_waddr),
        .wr_data(tlb_wdata[b])
    );
  end

  // Stage 5: TLB compare, answer or park
  always_comb begin
    tlb_entry_t entry;
    logic tlb_hit;
    logic fwd_page;
    logic [PFN_W-1:0] fwd_pfn;
    logic [12:0] room;

    entry = tlb_rdata[p4.va[PAGE_SHIFT+:3]];
    tlb_hit = p4_tlb_valid && entry.index == p4.key.index &&
        entry.page_hi == p4.va[VA_W-1:TLB_HI_SHIFT];
    fwd_page = p4.fwd && walk_kind[p4.walk] == KIND_PAGE;
    fwd_pfn = walk_beat[p4.walk][64*int'(p4.va[PAGE_SHIFT+:3])+PAGE_SHIFT+:PFN_W];
    room = 13'(PAGE_BYTES) - 13'(p4.va[PAGE_SHIFT-1:0]);

    s4_respond = 1'b0;
    s4_status = TPT_OK;
    s4_paddr = '0;
    s4_seg_len = '0;
    s4_need_walk = 1'b0;
    s4_kind = KIND_REGION;
    s4_walk_addr = {p4_region_addr[AXI_AW-1:6], 6'b0};
    s4_line = p4.va[VA_W-1:LINE_SHIFT];

    if (p4_host_err || (fwd_page && walk_err[p4.walk])) begin
      s4_respond = 1'b1;
      s4_status  = TPT_HOST;
    end else if (p4_region_miss) begin
      s4_need_walk = 1'b1;
    end else if (p4_status != TPT_OK) begin
      s4_respond = 1'b1;
      s4_status  = p4_status;
    end else if (p4.len == '0 || p4.check_only) begin
      // Check-only requests read no page list
      s4_respond = 1'b1;
    end else if (tlb_hit || fwd_page) begin
      s4_respond = 1'b1;
      s4_paddr   = {fwd_page ? fwd_pfn : entry.pfn, p4.va[PAGE_SHIFT-1:0]};
      s4_seg_len = (p4.len < room) ? p4.len : room;
    end else begin
      s4_need_walk = 1'b1;
      s4_kind = KIND_PAGE;
      s4_walk_addr = p4_line_addr;
    end
    s4_respond   = s4_respond && p4_valid;
    s4_need_walk = s4_need_walk && p4_valid;
  end

  // Join a walk already fetching the same data, else start one. While requests wait for a
  // free walk, only they may start one, and they take turns, so none of them can starve.
  always_comb begin
    s4_match = 1'b0;
    s4_match_walk = '0;
    s4_alloc = 1'b0;
    s4_alloc_walk = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      if (walk_state[w] != W_IDLE && !walk_stale[w] && walk_kind[w] == s4_kind &&
          walk_index[w] == p4.key.index && (s4_kind == KIND_REGION || walk_line[w] == s4_line)) begin
        s4_match = 1'b1;
        s4_match_walk = WALK_W'(w);
      end
      if (walk_state[w] == W_IDLE) begin
        s4_alloc = 1'b1;
        s4_alloc_walk = WALK_W'(w);
      end
    end
    s4_alloc = s4_alloc && s4_need_walk && !s4_match && (p4.retried || !retry_any);
    s4_attach = s4_need_walk && (s4_match || s4_alloc);
    s4_attach_walk = s4_match ? s4_match_walk : s4_alloc_walk;
  end

  // Responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_req.resp_valid <= 1'b0;
      rx_req.resp_valid <= 1'b0;
    end else begin
      tx_req.resp_valid <= s4_respond && !p4.src_rx;
      rx_req.resp_valid <= s4_respond && p4.src_rx;
    end
  end

  always_ff @(posedge clk) begin
    tx_req.resp_tag <= p4.tag;
    tx_req.resp_status <= s4_status;
    tx_req.resp_paddr <= s4_paddr;
    tx_req.resp_seg_len <= s4_seg_len;
    rx_req.resp_tag <= p4.tag;
    rx_req.resp_status <= s4_status;
    rx_req.resp_paddr <= s4_paddr;
    rx_req.resp_seg_len <= s4_seg_len;
  end

  // Slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) slot_state[s] <= S_FREE;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_state[s] == S_WAIT && walk_state[slot_op[s].walk] == W_DONE) begin
          slot_state[s] <= S_READY;
        end
      end
      if (replay_go) slot_state[replay_slot] <= S_BUSY;
      else if (tx_accept || rx_accept) slot_state[free_slot] <= S_BUSY;
      if (s4_respond) begin
        slot_state[p4.slot] <= S_FREE;
      end else if (s4_need_walk) begin
        if (!s4_attach) slot_state[p4.slot] <= S_RETRY;
        else if (s4_match && walk_state[s4_match_walk] == W_DONE) slot_state[p4.slot] <= S_READY;
        else slot_state[p4.slot] <= S_WAIT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_accept || rx_accept) slot_op[free_slot].fwd <= 1'b0;
    if (s4_need_walk) begin
      slot_op[p4.slot] <= p4;
      slot_op[p4.slot].fwd <= s4_attach;
      slot_op[p4.slot].walk <= s4_attach_walk;
      slot_op[p4.slot].checked <= (s4_kind == KIND_PAGE);
    end
  end

  // A walk stays until every request parked on it has replayed
  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      walk_ref[w] = s4_attach && s4_attach_walk == WALK_W'(w);
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_state[s] != S_FREE && slot_state[s] != S_RETRY && slot_op[s].fwd &&
            slot_op[s].walk == WALK_W'(w)) begin
          walk_ref[w] = 1'b1;
        end
      end
    end
  end

  // Walks
  qh_tpt_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .alloc       (s4_alloc),
      .alloc_walk  (s4_alloc_walk),
      .alloc_kind  (s4_kind),
      .alloc_index (p4.key.index),
      .alloc_line  (s4_line),
      .alloc_addr  (s4_walk_addr),
      .alloc_half  (p4_region_addr[5]),
      .walk_ref    (walk_ref),
      .rd          (rd),
      .walk_state  (walk_state),
      .walk_kind   (walk_kind),
      .walk_index  (walk_index),
      .walk_line   (walk_line),
      .walk_half   (walk_half),
      .walk_stale  (walk_stale),
      .walk_err    (walk_err),
      .walk_beat   (walk_beat),
      .walk_waiting(walk_waiting),
      .fill_valid  (fill_valid),
      .fill_walk   (fill_walk)
  );

  assign fill_enable = fill_valid && !walk_stale[fill_walk] && !walk_err[fill_walk];
  assign rc_we = fill_enable && walk_kind[fill_walk] == KIND_REGION;
  assign rc_waddr = walk_index[fill_walk][RC_IDX_W-1:0];
  assign rc_wdata = region_fields(
      qh_region_t'(walk_half[fill_walk] ?
      walk_beat[fill_walk][2*REGION_BITS-1:REGION_BITS] : walk_beat[fill_walk][REGION_BITS-1:0])
  );
  assign tlb_we = fill_enable && walk_kind[fill_walk] == KIND_PAGE;
  assign tlb_waddr = tlb_set(walk_line[fill_walk], walk_index[fill_walk]);

  always_comb begin
    for (int b = 0; b < TLB_BANKS; b++) begin
      tlb_wdata[b].index = walk_index[fill_walk];
      tlb_wdata[b].page_hi = walk_line[fill_walk][LINE_W-1:TLB_SET_W];
      tlb_wdata[b].pfn = walk_beat[fill_walk][b*64+PAGE_SHIFT+:PFN_W];
    end
  end

  // Valid bits, where a flush wins over a fill in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int e = 0; e < RC_ENTRIES; e++) rc_valid[e] <= 1'b0;
      for (int b = 0; b < TLB_BANKS; b++) begin
        for (int s = 0; s < TLB_SETS; s++) tlb_valid[b][s] <= 1'b0;
      end
    end else begin
      if (rc_we) rc_valid[rc_waddr] <= 1'b1;
      if (tlb_we) begin
        for (int b = 0; b < TLB_BANKS; b++) tlb_valid[b][tlb_waddr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rc_we) rc_tag[rc_waddr] <= walk_index[fill_walk][REGION_IDX_W-1:RC_IDX_W];
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      ev <= '0;
      ev[EV_TLB_MISS] <= s4_alloc && s4_kind == KIND_PAGE;
    end
  end

endmodule
