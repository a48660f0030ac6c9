// Unit testbench of the qh_sq list engine against reference lists and ring kept in queues
module tb_qh_sq_lists;
  import qh_pkg::*;
  import qh_sq_pkg::*;

  localparam int unsigned CYCLES = 80000;
  localparam int unsigned FILL_CYCLES = 40000;
  localparam int unsigned MIN_VISITS = 1000;
  localparam int unsigned MAX_OUTSTANDING = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic insert_valid;
  logic insert_ready;
  logic [SLOT_W-1:0] insert_slot;
  logic [CONN_W-1:0] insert_conn;
  logic [DEST_W-1:0] insert_dest;
  logic finish_valid;
  logic finish_ready;
  logic finish_remove;
  logic [DEST_W-1:0] finish_dest;
  logic [SLOT_W-1:0] finish_head;
  deficit_t finish_deficit;
  logic visit_allowed;
  logic visit_start;
  logic visit_valid;
  logic [DEST_W-1:0] visit_dest;
  deficit_t visit_deficit;
  logic [SLOT_W-1:0] visit_head;
  logic [CONN_W-1:0] visit_conn;
  logic slot_free_valid;
  logic [SLOT_W-1:0] slot_free;
  logic [SLOT_W:0] ring_count;

  qh_sq_lists dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .insert_valid   (insert_valid),
      .insert_ready   (insert_ready),
      .insert_slot    (insert_slot),
      .insert_conn    (insert_conn),
      .insert_dest    (insert_dest),
      .finish_valid   (finish_valid),
      .finish_ready   (finish_ready),
      .finish_remove  (finish_remove),
      .finish_dest    (finish_dest),
      .finish_head    (finish_head),
      .finish_deficit (finish_deficit),
      .visit_allowed  (visit_allowed),
      .visit_start    (visit_start),
      .visit_valid    (visit_valid),
      .visit_dest     (visit_dest),
      .visit_deficit  (visit_deficit),
      .visit_head     (visit_head),
      .visit_conn     (visit_conn),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .ring_count     (ring_count)
  );

  // Reference lists, head first, and the ring in push order
  typedef struct {
    int slot;
    int conn;
  } member_t;

  typedef struct {
    int dest;
    int deficit;
    int head;
    int conn;
  } visit_t;

  member_t lists[int][$];
  int ring_dest[$];
  int ring_deficit[$];
  visit_t expected_visits[$];
  int expected_frees[$];
  int free_slots[$];
  visit_t returned[$];
  int dests;
  int outstanding;
  int errors;
  int operations;
  int visits_seen;
  int frees_seen;
  int cycle;
  int phase_start;
  bit fresh;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, text);
  endfunction

  function automatic void ring_push(int dest, int deficit);
    ring_dest.push_back(dest);
    ring_deficit.push_back(deficit);
  endfunction

  // The engine picks among its queued finishes, inserts and visits itself, so the reference
  // follows its choice at issue and then checks every result against its own lists
  always @(posedge clk) begin
    if (rst_n && (dut.start_finish || dut.start_insert || dut.start_visit)) begin
      int dest;
      operations++;
      dest = int'(dut.issue_op.dest);
      if (dut.start_insert) begin
        if (!lists.exists(dest) || lists[dest].size() == 0) ring_push(dest, 0);
        lists[dest].push_back('{int'(dut.issue_op.slot), int'(dut.issue_op.conn)});
      end else if (dut.start_finish) begin
        if (!lists.exists(dest) || lists[dest].size() == 0 ||
            lists[dest][0].slot != int'(dut.issue_op.slot)) begin
          error($sformatf("finish of dest %0d names slot %0d, which is not its head", dest,
                          dut.issue_op.slot));
        end else begin
          member_t head;
          head = lists[dest].pop_front();
          if (dut.fin_remove) begin
            expected_frees.push_back(head.slot);
            if (lists[dest].size() != 0) ring_push(dest, int'(dut.issue_op.deficit));
          end else begin
            lists[dest].push_back(head);
            ring_push(dest, int'(dut.issue_op.deficit));
          end
        end
      end else begin
        int want_dest;
        int want_deficit;
        want_dest = ring_dest.pop_front();
        want_deficit = ring_deficit.pop_front();
        if (dest != want_dest || int'(dut.issue_op.deficit) != want_deficit)
          error($sformatf("visit of dest %0d deficit %0d, ring holds dest %0d deficit %0d next",
                          dest, dut.issue_op.deficit, want_dest, want_deficit));
        expected_visits.push_back('{want_dest, want_deficit, lists[want_dest][0].slot,
                                    lists[want_dest][0].conn});
      end
    end

    if (rst_n && visit_valid) begin
      visit_t want;
      visits_seen++;
      want = expected_visits.pop_front();
      if (int'(visit_dest) != want.dest || int'(visit_deficit) != want.deficit ||
          int'(visit_head) != want.head || int'(visit_conn) != want.conn)
        error($sformatf("visit dest %0d deficit %0d head %0d conn %0d, expected %0d %0d %0d %0d",
                        visit_dest, visit_deficit, visit_head, visit_conn, want.dest, want.deficit,
                        want.head, want.conn));
      returned.push_back('{int'(visit_dest), int'(visit_deficit), int'(visit_head), 0});
    end

    if (rst_n && slot_free_valid) begin
      int want;
      frees_seen++;
      want = expected_frees.pop_front();
      if (int'(slot_free) != want) error($sformatf("slot %0d freed, expected %0d", slot_free, want));
      free_slots.push_back(int'(slot_free));
    end
  end

  // Stimulus. Few destinations make operations on one list meet in the pipeline, and many spread
  // them over the bitmap words.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      insert_valid <= 1'b0;
      finish_valid <= 1'b0;
      visit_allowed <= 1'b0;
      outstanding = 0;
      // An insert waits for the first cycle after the reset
      if (fresh) begin
        insert_valid <= 1'b1;
        insert_slot <= SLOT_W'(free_slots.pop_front());
        insert_conn <= CONN_W'($urandom);
        insert_dest <= DEST_W'($urandom_range(dests - 1, 0));
        fresh = 0;
      end
    end else begin
      if (visit_start) outstanding++;
      if (insert_valid && insert_ready) insert_valid <= 1'b0;
      if (finish_valid && finish_ready) begin
        finish_valid <= 1'b0;
        outstanding--;
      end

      if ((!insert_valid || insert_ready) && free_slots.size() > 16 &&
          cycle - phase_start < FILL_CYCLES && $urandom_range(99, 0) < 40) begin
        insert_valid <= 1'b1;
        insert_slot <= SLOT_W'(free_slots.pop_front());
        insert_conn <= CONN_W'($urandom);
        insert_dest <= DEST_W'($urandom_range(dests - 1, 0));
      end

      if ((!finish_valid || finish_ready) && returned.size() != 0 && $urandom_range(99, 0) < 60)
          begin
        visit_t done;
        done = returned.pop_front();
        finish_valid <= 1'b1;
        finish_dest <= DEST_W'(done.dest);
        finish_head <= SLOT_W'(done.head);
        finish_deficit <= deficit_t'($urandom_range(200, 0) - 100);
        finish_remove <= $urandom_range(99, 0) < ((cycle - phase_start < FILL_CYCLES) ? 30 : 70);
      end

      // Registered here, so a start in this cycle counts as well
      visit_allowed <= (outstanding + int'(visit_start)) < MAX_OUTSTANDING - 1 &&
          $urandom_range(99, 0) < 80;
    end
  end

  function automatic void restart_reference();
    lists.delete();
    ring_dest.delete();
    ring_deficit.delete();
    expected_visits.delete();
    expected_frees.delete();
    returned.delete();
    free_slots.delete();
    for (int i = 0; i < N_SLOTS; i++) free_slots.push_back(i);
    free_slots.shuffle();
  endfunction

  // The engine is reset once in the middle of its fill, with lists, tails and bitmap words left
  // in the RAMs, and must then start from empty lists and take an insert in the first cycle
  initial begin
    int choices[6] = '{1, 2, 3, 8, 64, 200};
    int reset_at;
    int visits_before;
    dests = choices[$urandom_range(5, 0)];
    reset_at = $urandom_range(20000, 5000);
    restart_reference();
    $display("%0d destinations, reset after %0d cycles", dests, reset_at);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (reset_at) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    restart_reference();
    $display("reset with %0d operations and %0d visits done", operations, visits_seen);
    phase_start = cycle;
    visits_before = visits_seen;
    fresh = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("%0d operations, %0d visits, %0d slots freed, %0d errors", operations, visits_seen,
             frees_seen, errors);
    if (visits_seen - visits_before < MIN_VISITS)
      error($sformatf("only %0d visits after the reset", visits_seen - visits_before));
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
