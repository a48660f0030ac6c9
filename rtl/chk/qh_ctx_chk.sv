// Checker bound into qh_ctx
module qh_ctx_chk
  import qh_pkg::*;
#(
    parameter int unsigned SHORT_PIN_W = 10,
    parameter int unsigned LONG_PIN_W = 8,
    parameter int unsigned SLOT_W = 3,
    parameter int unsigned TAG_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic is_inval,
    input logic cmd_busy,

    input logic [CTX_ENTRIES-1:0][            1:0] entry_state,
    input logic [CTX_ENTRIES-1:0][      TAG_W-1:0] entry_tag,
    input logic [CTX_ENTRIES-1:0][SHORT_PIN_W-1:0] short_pins,
    input logic [CTX_ENTRIES-1:0][ LONG_PIN_W-1:0] long_pins,
    input logic [CTX_ENTRIES-1:0][            3:0] short_delta,
    input logic [CTX_ENTRIES-1:0][            3:0] long_delta,

    input logic                 do_alloc,
    input logic [CTX_IDX_W-1:0] alloc_idx,
    input logic                 do_hit,
    input logic                 join_blocked,
    input logic                 s1_long,
    input logic                 push_valid,
    input logic                 queue_ready,

    input logic [CTX_MISS_SLOTS-1:0]                slot_busy,
    input logic [CTX_MISS_SLOTS-1:0]                slot_wb_open,
    input logic [CTX_MISS_SLOTS-1:0]                slot_need_gather,
    input logic [CTX_MISS_SLOTS-1:0][   CONN_W-1:0] slot_conn,
    input logic [CTX_MISS_SLOTS-1:0][   CONN_W-1:0] slot_victim_conn,
    input logic [CTX_MISS_SLOTS-1:0][CTX_IDX_W-1:0] slot_idx,

    input logic                 fill_valid,
    input logic [CTX_IDX_W-1:0] fill_idx,
    input logic [   CONN_W-1:0] fill_conn,

    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic [      AXI_AW-1:0] ar_addr,
    input logic [    AXI_LENW-1:0] ar_len,
    input logic [CLIENT_TAG_W-1:0] ar_tag,
    input logic                    aw_valid,
    input logic                    aw_ready,
    input logic [      AXI_AW-1:0] aw_addr,
    input logic [    AXI_LENW-1:0] aw_len,
    input logic [CLIENT_TAG_W-1:0] aw_tag,
    input logic                    w_valid,
    input logic                    w_ready,
    input logic [      AXI_DW-1:0] w_data,
    input logic                    w_last,

    input logic sq_resp_valid,
    input logic rx_resp_valid,
    input logic sq_req_ready,
    input logic rx_req_ready
);

  localparam logic [1:0] ENTRY_FILL = 2'd1;
  localparam logic [1:0] ENTRY_INVALID = 2'd0;

  // Pin count arithmetic
  logic short_underflow;
  logic short_overflow;
  logic long_underflow;
  logic long_overflow;

  always_comb begin
    short_underflow = 1'b0;
    short_overflow  = 1'b0;
    long_underflow  = 1'b0;
    long_overflow   = 1'b0;
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      if (int'(short_pins[e]) + int'($signed(short_delta[e])) < 0) short_underflow = 1'b1;
      if (int'(short_pins[e]) + int'($signed(short_delta[e])) >= (1 << SHORT_PIN_W))
        short_overflow = 1'b1;
      if (int'(long_pins[e]) + int'($signed(long_delta[e])) < 0) long_underflow = 1'b1;
      if (int'(long_pins[e]) + int'($signed(long_delta[e])) >= (1 << LONG_PIN_W))
        long_overflow = 1'b1;
    end
  end

  a_short_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !short_underflow);
  a_short_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !short_overflow);
  a_long_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !long_underflow);
  a_long_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !long_overflow);

  // Victims are unpinned and not in fill
  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   do_alloc |-> (short_pins[alloc_idx] == '0) && (long_pins[alloc_idx] == '0) &&
                   (entry_state[alloc_idx] != ENTRY_FILL));

  // A lookup of a line being filled always finds its waiter free, because a requester never has
  // two lookups out on one tag
  a_join_room :
  assert property (@(posedge clk) disable iff (!rst_n) !join_blocked);

  // Long pins hold at most CTX_LONG_PIN_WAYS ways of a set, and a set holds a tag once
  logic long_ways_over;
  logic tag_twice;

  always_comb begin
    int unsigned ways;
    long_ways_over = 1'b0;
    tag_twice = 1'b0;
    for (int s = 0; s < CTX_SETS; s++) begin
      ways = 0;
      for (int w = 0; w < CTX_WAYS; w++) begin
        if (long_pins[s*CTX_WAYS+w] != '0) ways++;
        for (int v = w + 1; v < CTX_WAYS; v++) begin
          if ((entry_state[s*CTX_WAYS+w] != ENTRY_INVALID) &&
              (entry_state[s*CTX_WAYS+v] != ENTRY_INVALID) &&
              (entry_tag[s*CTX_WAYS+w] == entry_tag[s*CTX_WAYS+v]))
            tag_twice = 1'b1;
        end
      end
      if (ways > CTX_LONG_PIN_WAYS) long_ways_over = 1'b1;
    end
  end

  a_long_ways :
  assert property (@(posedge clk) disable iff (!rst_n) !long_ways_over);
  a_tag_once :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_twice);

  // A fetch never passes an open writeback of the same connection
  logic fetch_passes_writeback;
  logic [CONN_W-1:0] fetch_conn;

  assign fetch_conn = slot_conn[ar_tag[SLOT_W-1:0]];

  always_comb begin
    fetch_passes_writeback = 1'b0;
    for (int s = 0; s < CTX_MISS_SLOTS; s++) begin
      if (slot_busy[s] && slot_wb_open[s] && (slot_victim_conn[s] == fetch_conn))
        fetch_passes_writeback = 1'b1;
    end
  end

  a_fetch_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid && ar_ready |-> !fetch_passes_writeback);

  // The owners' copy of an entry is gathered before a fill replaces it
  logic fill_before_gather;

  always_comb begin
    fill_before_gather = 1'b0;
    for (int s = 0; s < CTX_MISS_SLOTS; s++) begin
      if (slot_busy[s] && slot_need_gather[s] && (slot_idx[s] == fill_idx))
        fill_before_gather = 1'b1;
    end
  end

  a_gather_before_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> !fill_before_gather);
  a_fill_set :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_valid |-> (fill_idx[CTX_IDX_W-1:CTX_WAY_W] == fill_conn[CTX_SET_W-1:0]));

  a_queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_ready);

  // One record, one burst
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (ar_len == AXI_LENW'(1)));
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> (aw_len == AXI_LENW'(1)));
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (ar_addr[6:0] == '0));
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> (aw_addr[6:0] == '0));

  // Nothing is accepted or answered in the cycle reset ends
  a_quiet_after_reset :
  assert property (@(posedge clk) rst_n && !$past(
      rst_n
  ) |-> !sq_req_ready && !rx_req_ready && !sq_resp_valid && !rx_resp_valid && !ar_valid &&
      !aw_valid && !w_valid);

  // Handshakes
  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + CLIENT_TAG_W)
  ) u_ar_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload({ar_addr, ar_len, ar_tag})
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + AXI_LENW + CLIENT_TAG_W)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (aw_valid),
      .ready  (aw_ready),
      .payload({aw_addr, aw_len, aw_tag})
  );

  qh_hs_chk #(
      .WIDTH(AXI_DW + 1)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (w_valid),
      .ready  (w_ready),
      .payload({w_data, w_last})
  );

  // Coverage
  c_long_hit :
  cover property (@(posedge clk) disable iff (!rst_n) do_hit && s1_long);

  // Every invalidate step belongs to a command in flight and ends it
  a_inval_of_command :
  assert property (@(posedge clk) disable iff (!rst_n) is_inval |-> cmd_busy ##1 !cmd_busy);

endmodule

bind qh_ctx qh_ctx_chk #(
    .SHORT_PIN_W(SHORT_PIN_W),
    .LONG_PIN_W (LONG_PIN_W),
    .SLOT_W     (SLOT_W),
    .TAG_W      (TAG_W)
) u_ctx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .is_inval(is_inval),
    .cmd_busy(cmd_busy),
    .entry_state     (u_tags.entry_state),
    .entry_tag       (u_tags.entry_tag),
    .short_pins      (short_pins),
    .long_pins       (long_pins),
    .short_delta     (u_pins.short_delta),
    .long_delta      (u_pins.long_delta),
    .do_alloc        (do_alloc),
    .alloc_idx       (alloc_idx),
    .do_hit          (do_hit),
    .join_blocked    (is_lookup && !hit_any && fill_match && !join_room),
    .s1_long         (s1_long),
    .push_valid      (do_alloc && victim_dirty),
    .queue_ready     (u_wb.queue_ready),
    .slot_busy       (slot_busy),
    .slot_wb_open    (slot_wb_open),
    .slot_need_gather(slot_need_gather),
    .slot_conn       (slot_conn),
    .slot_victim_conn(slot_victim_conn),
    .slot_idx        (slot_idx),
    .fill_valid      (fill.fill_valid),
    .fill_idx        (fill.fill_idx),
    .fill_conn       (fill.fill_conn),
    .ar_valid        (rd.ar_valid),
    .ar_ready        (rd.ar_ready),
    .ar_addr         (rd.ar_addr),
    .ar_len          (rd.ar_len),
    .ar_tag          (rd.ar_tag),
    .aw_valid        (wr.aw_valid),
    .aw_ready        (wr.aw_ready),
    .aw_addr         (wr.aw_addr),
    .aw_len          (wr.aw_len),
    .aw_tag          (wr.aw_tag),
    .w_valid         (wr.w_valid),
    .w_ready         (wr.w_ready),
    .w_data          (wr.w_data),
    .w_last          (wr.w_last),
    .sq_resp_valid   (lk_sq.resp_valid),
    .rx_resp_valid   (lk_rx.resp_valid),
    .sq_req_ready    (lk_sq.req_ready),
    .rx_req_ready    (lk_rx.req_ready)
);
