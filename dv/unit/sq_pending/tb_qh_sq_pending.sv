// Unit testbench of the qh_sq pending bitmap against a reference set of pending connections
module tb_qh_sq_pending;
  import qh_pkg::*;

  localparam int unsigned PHASES = 12;
  localparam int unsigned PHASE_CYCLES = 3000;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned MIN_TAKES = 5000;
  localparam int unsigned WORD_BITS = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic unblock_valid;
  logic [CONN_W-1:0] unblock_conn;
  logic set_valid;
  logic set_ready;
  logic [CONN_W-1:0] set_conn;
  logic take_allowed;
  logic take_start;
  logic result_valid;
  logic result_found;
  logic [CONN_W-1:0] result_conn;
  logic pending_any;

  qh_sq_pending dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .unblock_valid(unblock_valid),
      .unblock_conn (unblock_conn),
      .set_valid    (set_valid),
      .set_ready    (set_ready),
      .set_conn     (set_conn),
      .take_allowed (take_allowed),
      .take_start   (take_start),
      .result_valid (result_valid),
      .result_found (result_found),
      .result_conn  (result_conn),
      .pending_any  (pending_any)
  );

  // Reference: every connection given to the bitmap and not yet taken back
  bit pending[int];
  int words[$];
  int errors;
  int cycle;
  int entered;
  int takes;
  int empty_takes;
  int directed;
  int unblock_pct;
  int set_pct;
  int take_pct;
  bit feeding;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, text);
  endfunction

  // A connection of one of this phase's words that is neither pending, waiting to be set nor
  // taken, or -1 when the tries run out
  function automatic int pick_conn(int taken);
    for (int i = 0; i < 16; i++) begin
      int conn;
      conn = words[$urandom_range(words.size()-1, 0)] * WORD_BITS +
          $urandom_range(WORD_BITS - 1, 0);
      if (!pending.exists(conn) && !(set_valid && int'(set_conn) == conn) && conn != taken)
        return conn;
    end
    return -1;
  endfunction

  // Checks on what the bitmap gave back in the cycle just ended, then the next stimulus, random
  // while feeding and only takes otherwise
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      unblock_valid <= 1'b0;
      set_valid <= 1'b0;
      take_allowed <= 1'b0;
    end else begin
      int held;
      int unblock_next;
      int set_next;
      held = pending.num();
      if (result_valid && result_found) begin
        takes++;
        if (!pending.exists(int'(result_conn))) begin
          error($sformatf("connection %0d taken, which is not pending", result_conn));
        end else begin
          pending.delete(int'(result_conn));
          held--;
        end
      end else if (result_valid) begin
        empty_takes++;
      end
      if (held != 0 && !pending_any)
        error($sformatf("pending_any low with %0d connections pending", held));
      if (unblock_valid) begin
        pending[int'(unblock_conn)] = 1'b1;
        entered++;
      end
      if (set_valid && set_ready) begin
        pending[int'(set_conn)] = 1'b1;
        entered++;
      end

      if (set_valid && set_ready) set_valid <= 1'b0;
      unblock_valid <= 1'b0;
      if (feeding) begin
        unblock_next = ($urandom_range(99, 0) < unblock_pct) ? pick_conn(-1) : -1;
        if (unblock_next >= 0) begin
          unblock_valid <= 1'b1;
          unblock_conn  <= CONN_W'(unblock_next);
        end
        if ((!set_valid || set_ready) && $urandom_range(99, 0) < set_pct) begin
          set_next = pick_conn(unblock_next);
          if (set_next >= 0) begin
            set_valid <= 1'b1;
            set_conn  <= CONN_W'(set_next);
          end
        end
        take_allowed <= $urandom_range(99, 0) < take_pct;
      end else begin
        take_allowed <= 1'b1;
      end
    end
  end

  // Two updates of one word with exactly one other update between them, each an unblock so that
  // it reaches the read-modify-write in the cycle it is given. The later update must see the
  // earlier one, which by then is neither in the RAM nor in the write register.
  task automatic spaced_pair(int word, int other);
    int first;
    int second;
    int middle;
    first  = word * WORD_BITS + $urandom_range(WORD_BITS / 2 - 1, 0);
    second = word * WORD_BITS + $urandom_range(WORD_BITS - 1, WORD_BITS / 2);
    middle = other * WORD_BITS + $urandom_range(WORD_BITS - 1, 0);
    if (pending.exists(first) || pending.exists(second) || pending.exists(middle)) return;
    directed++;
    @(negedge clk);
    force unblock_valid = 1'b1;
    force unblock_conn = CONN_W'(first);
    @(negedge clk);
    force unblock_conn = CONN_W'(middle);
    @(negedge clk);
    force unblock_conn = CONN_W'(second);
    @(negedge clk);
    release unblock_valid;
    release unblock_conn;
    unblock_valid = 1'b0;
  endtask

  initial begin
    int pool[8] = '{0, 1, 16, 17, 18, 511, 512, 1023};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int phase = 0; phase < PHASES; phase++) begin
      int limit;
      // Few words make updates of one word meet in the pipeline
      words.delete();
      repeat ($urandom_range(4, 1)) words.push_back(pool[$urandom_range(7, 0)]);
      unblock_pct = $urandom_range(90, 10);
      set_pct = $urandom_range(60, 0);
      take_pct = $urandom_range(100, 10);
      for (int i = 0; i < 8; i++) begin
        int word;
        int other;
        word = pool[$urandom_range(7, 1)];
        do other = pool[$urandom_range(7, 0)]; while (other == word);
        spaced_pair(word, other);
        repeat ($urandom_range(3, 0)) @(posedge clk);
      end

      feeding = 1'b1;
      repeat (PHASE_CYCLES) @(posedge clk);
      feeding = 1'b0;

      // Every connection must come back once nothing new arrives
      limit   = DRAIN_LIMIT;
      while (limit != 0 && (pending.num() != 0 || pending_any || set_valid)) begin
        @(posedge clk);
        limit--;
      end
      if (pending.num() != 0) begin
        int first;
        void'(pending.first(first));
        error($sformatf(
              "phase %0d: %0d connections never taken, first %0d", phase, pending.num(), first));
      end
      if (pending_any) error($sformatf("phase %0d: pending_any stays high after the drain", phase));
      pending.delete();
      repeat (5) @(posedge clk);
    end

    $display("%0d connections entered, %0d taken, %0d takes found nothing, %0d spaced pairs",
             entered, takes, empty_takes, directed);
    if (takes < MIN_TAKES) error($sformatf("only %0d takes", takes));
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
