// Admission of read and atomic requests to the responder's entries. A request takes the lowest
// free entry unless the free entries are kept for others: the last one for a request at its
// connection's epsn, and one per connection in the waiter queue, in the order they joined. The
// queue holds connections refused at their epsn and is kept packed, oldest first.
module qh_resp_intake
  import qh_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input qh_cfg_t cfg,

    input logic [RSP_WAIT_TIME_W-1:0] now,

    // Request in its handshake cycle
    input logic                 req_valid,
    input logic [CTX_IDX_W-1:0] req_idx,
    input logic                 req_at_epsn,

    input logic [RSP_ENTRIES-1:0] free,
    input logic [  RSP_ENTRY_W:0] free_count,

    output logic                   take,
    output logic [RSP_ENTRY_W-1:0] take_entry,
    output logic                   refuse,
    output logic [  RSP_ENTRY_W:0] waiter_count
);

  localparam int unsigned WAITER_W = $clog2(RSP_WAITERS);

  logic [RSP_WAITERS-1:0] waiter_valid;
  logic [RSP_WAITERS-1:0][CTX_IDX_W-1:0] waiter_idx;
  logic [RSP_WAITERS-1:0][RSP_WAIT_TIME_W-1:0] waiter_stamp;

  logic [RSP_WAITERS-1:0] hit;
  logic queued;
  logic [WAITER_W-1:0] position;
  logic [RSP_WAITERS-1:0] expired;
  logic any_expired;
  logic [WAITER_W-1:0] expired_position;
  logic [RSP_ENTRY_W:0] unreserved;
  logic admit;

  logic remove;
  logic [WAITER_W-1:0] remove_position;
  logic append;
  logic refresh;
  logic [RSP_WAIT_TIME_W-1:0] hold_time;

  // Queue lookup
  always_comb begin
    hit = '0;
    for (int unsigned w = 0; w < RSP_WAITERS; w++) begin
      hit[w] = waiter_valid[w] && (waiter_idx[w] == req_idx);
    end
    queued   = |hit;
    position = '0;
    for (int w = RSP_WAITERS - 1; w >= 0; w--) begin
      if (hit[w]) position = WAITER_W'(w);
    end
  end

  // Waiters whose last refusal is 4 * BACKOFF cycles old
  assign hold_time = RSP_WAIT_TIME_W'({cfg.backoff, 2'b00});

  always_comb begin
    expired = '0;
    for (int unsigned w = 0; w < RSP_WAITERS; w++) begin
      expired[w] = waiter_valid[w] && ((now - waiter_stamp[w]) >= hold_time);
    end
    any_expired = |expired;
    expired_position = '0;
    for (int w = RSP_WAITERS - 1; w >= 0; w--) begin
      if (expired[w]) expired_position = WAITER_W'(w);
    end
  end

  // Admission
  assign unreserved = (free_count > waiter_count) ? free_count - waiter_count : '0;

  always_comb begin
    if (queued && req_at_epsn) begin
      admit = free_count > (RSP_ENTRY_W + 1)'(position);
    end else begin
      admit = (unreserved >= (RSP_ENTRY_W + 1)'(2)) ||
              ((unreserved == (RSP_ENTRY_W + 1)'(1)) && req_at_epsn);
    end
  end

  always_comb begin
    take_entry = '0;
    for (int e = RSP_ENTRIES - 1; e >= 0; e--) begin
      if (free[e]) take_entry = RSP_ENTRY_W'(e);
    end
  end

  assign take = req_valid && admit;
  assign refuse = req_valid && !admit;

  // Queue updates, at most one removal per cycle
  assign append = refuse && req_at_epsn && !queued && (waiter_count != (RSP_ENTRY_W + 1)'(RSP_WAITERS));
  assign refresh = refuse && req_at_epsn && queued;

  always_comb begin
    remove = 1'b0;
    remove_position = '0;
    if (take && queued) begin
      remove = 1'b1;
      remove_position = position;
    end else if (!req_valid && any_expired) begin
      remove = 1'b1;
      remove_position = expired_position;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiter_valid <= '0;
      waiter_idx   <= '0;
      waiter_stamp <= '0;
      waiter_count <= '0;
    end else begin
      if (remove) begin
        for (int unsigned w = 0; w < RSP_WAITERS; w++) begin
          if (WAITER_W'(w) >= remove_position) begin
            if (w == RSP_WAITERS - 1) begin
              waiter_valid[w] <= 1'b0;
            end else begin
              waiter_valid[w] <= waiter_valid[w+1];
              waiter_idx[w]   <= waiter_idx[w+1];
              waiter_stamp[w] <= waiter_stamp[w+1];
            end
          end
        end
        waiter_count <= waiter_count - 1'b1;
      end

      if (append) begin
        waiter_valid[waiter_count[WAITER_W-1:0]] <= 1'b1;
        waiter_idx[waiter_count[WAITER_W-1:0]] <= req_idx;
        waiter_stamp[waiter_count[WAITER_W-1:0]] <= now;
        waiter_count <= waiter_count + 1'b1;
      end

      if (refresh) begin
        waiter_stamp[position] <= now;
      end
    end
  end

endmodule
