// Checker bound into qh_resp
module qh_resp_chk
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input qh_rsp_flops_t entries[RSP_ENTRIES],
    input logic [RSP_ENTRY_W:0] free_count,
    input logic [RSP_ENTRY_W:0] waiter_count,

    input logic req_valid,
    input logic req_at_epsn,
    input logic answer_valid,
    input logic take,
    input logic [RSP_ENTRY_W-1:0] take_entry,

    input logic job_valid,
    input logic job_ready,
    input qh_rsp_job_t job,
    input logic build_valid,
    input logic build_room,
    input logic end_valid,
    input logic [RSP_ENTRY_W-1:0] end_entry,
    input logic pick_valid,
    input logic pick_resend,
    input logic [RSP_ENTRY_W-1:0] pick_entry,

    input logic start_valid,
    input logic start_ready,
    input logic [RSP_ENTRY_W-1:0] start_entry,
    input logic placed_valid,
    input logic placed_ready,
    input logic [CTX_IDX_W+PSN_W-1:0] placed,

    input logic rack_valid,
    input logic rack_ready,

    input logic ar_valid,
    input logic ar_ready,
    input logic [AXI_AW+CLIENT_TAG_W-1:0] ar,
    input logic r_valid,
    input logic [CLIENT_TAG_W-1:0] r_tag,
    input logic r_last,
    input logic aw_valid,
    input logic aw_ready,
    input logic [AXI_AW+CLIENT_TAG_W-1:0] aw,
    input logic w_valid,
    input logic w_ready,
    input logic [AXI_DW+AXI_SW-1:0] w,
    input logic b_valid,
    input logic [CLIENT_TAG_W-1:0] b_tag,
    input logic [RSP_SLOTS-1:0] slot_busy
);

  logic [RSP_ENTRIES-1:0] free;
  logic [RSP_ENTRIES-1:0] running;
  int unsigned running_count;

  always_comb begin
    running_count = 0;
    for (int unsigned e = 0; e < RSP_ENTRIES; e++) begin
      free[e] = (entries[e].state == RSP_FREE);
      running[e] = (entries[e].state == RSP_RUN);
      running_count += 32'(running[e]);
    end
  end

  // Handshakes
  qh_hs_chk #(
      .WIDTH($bits(qh_rsp_job_t))
  ) u_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (job_valid),
      .ready  (job_ready),
      .payload(job)
  );

  qh_hs_chk #(
      .WIDTH(RSP_ENTRY_W)
  ) u_start_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (start_valid),
      .ready  (start_ready),
      .payload(start_entry)
  );

  qh_hs_chk #(
      .WIDTH(CTX_IDX_W + PSN_W)
  ) u_placed_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (placed_valid),
      .ready  (placed_ready),
      .payload(placed)
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + CLIENT_TAG_W)
  ) u_ar_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ar_valid),
      .ready  (ar_ready),
      .payload(ar)
  );

  qh_hs_chk #(
      .WIDTH(AXI_AW + CLIENT_TAG_W)
  ) u_aw_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (aw_valid),
      .ready  (aw_ready),
      .payload(aw)
  );

  qh_hs_chk #(
      .WIDTH(AXI_DW + AXI_SW)
  ) u_w_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (w_valid),
      .ready  (w_ready),
      .payload(w)
  );

  a_rack_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rack_valid
  ) && !$isunknown(
      rack_ready
  ));

  // Every request is answered in the next cycle
  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> answer_valid);

  a_answer_only :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> $past(req_valid));

  // Entry count and the entries kept back
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == ($countones(free)));

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free[take_entry]);

  a_last_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && !req_at_epsn |-> free_count >= waiter_count + 2);

  a_waiters_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiter_count <= RSP_WAITERS);

  // Jobs: the FIFO always has room, jobs stay within the window and every end has a job
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> build_room);

  a_job_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid && !pick_resend |->
                   (entries[pick_entry].next - entries[pick_entry].una) < PSN_W'(RSP_WINDOW));

  a_job_in_response :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid && !pick_resend |->
                   entries[pick_entry].next != entries[pick_entry].last + 1'b1);

  a_end_counted :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> entries[end_entry].jobs != '0);

  a_picked_active :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid |-> entries[pick_entry].state == RSP_ACTIVE);

  // Atomics: slots match running entries, AXI responses name a running entry
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) running_count <= RSP_SLOTS);

  a_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) >= running_count);

  a_ar_running :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid |-> running[ar[RSP_ENTRY_W-1:0]]);

  a_r_running :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_valid |-> running[r_tag[RSP_ENTRY_W-1:0]] && r_last);

  a_b_running :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> running[b_tag[RSP_ENTRY_W-1:0]]);

  // No two atomics of one line in flight, and one tail per line
  for (genvar i = 0; i < RSP_ENTRIES; i++) begin : g_pair_i
    for (genvar j = i + 1; j < RSP_ENTRIES; j++) begin : g_pair_j
      a_one_atomic_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
                       running[i] && running[j] |-> entries[i].line != entries[j].line);

      a_one_tail_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
                       entries[i].line_tail && entries[j].line_tail |->
                       entries[i].line != entries[j].line);
    end
  end

  // An atomic reads its line once and writes it at most once, after the read, per acceptance
  logic [RSP_ENTRIES-1:0] read_issued;
  logic [RSP_ENTRIES-1:0] write_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued  <= '0;
      write_issued <= '0;
    end else begin
      if (ar_valid && ar_ready) read_issued[ar[RSP_ENTRY_W-1:0]] <= 1'b1;
      if (aw_valid && aw_ready) write_issued[aw[RSP_ENTRY_W-1:0]] <= 1'b1;
      if (take) begin
        read_issued[take_entry]  <= 1'b0;
        write_issued[take_entry] <= 1'b0;
      end
    end
  end

  a_atomic_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid && ar_ready |-> !read_issued[ar[RSP_ENTRY_W-1:0]]);

  a_atomic_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid && aw_ready |-> !write_issued[aw[RSP_ENTRY_W-1:0]]);

  a_atomic_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid && aw_ready |-> read_issued[aw[RSP_ENTRY_W-1:0]]);

  // A waiting atomic waits on a live atomic of its own line
  for (genvar i = 0; i < RSP_ENTRIES; i++) begin : g_wait
    a_wait_target :
    assert property (@(posedge clk) disable iff (!rst_n)
                     entries[i].state == RSP_WAIT |->
                     (entries[entries[i].wait_on].state inside {RSP_WAIT, RSP_ISSUE, RSP_RUN}) &&
                     (entries[entries[i].wait_on].line == entries[i].line));

    a_jobs_bound :
    assert property (@(posedge clk) disable iff (!rst_n) entries[i].jobs <= RSP_WINDOW);
  end

endmodule

bind qh_resp qh_resp_chk u_resp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .entries     (entries),
    .free_count  (free_count),
    .waiter_count(waiter_count),
    .req_valid   (req.valid),
    .req_at_epsn (req.at_epsn),
    .answer_valid(req.answer_valid),
    .take        (take),
    .take_entry  (take_entry),
    .job_valid   (tx.job_valid),
    .job_ready   (tx.job_ready),
    .job         (tx.job),
    .build_valid (u_jobs.build_valid),
    .build_room  (u_jobs.fifo_ready),
    .end_valid   (tx.end_valid),
    .end_entry   (tx.end_entry),
    .pick_valid  (pick_valid),
    .pick_resend (pick_resend),
    .pick_entry  (pick_entry),
    .start_valid (rstart.start_valid),
    .start_ready (rstart.start_ready),
    .start_entry (rstart.start_entry),
    .placed_valid(rstart.placed_valid),
    .placed_ready(rstart.placed_ready),
    .placed      ({rstart.placed_idx, rstart.placed_psn}),
    .rack_valid  (rack.valid),
    .rack_ready  (rack.ready),
    .ar_valid    (rd.ar_valid),
    .ar_ready    (rd.ar_ready),
    .ar          ({rd.ar_addr, rd.ar_tag}),
    .r_valid     (rd.r_valid),
    .r_tag       (rd.r_tag),
    .r_last      (rd.r_last),
    .aw_valid    (wr.aw_valid),
    .aw_ready    (wr.aw_ready),
    .aw          ({wr.aw_addr, wr.aw_tag}),
    .w_valid     (wr.w_valid),
    .w_ready     (wr.w_ready),
    .w           ({wr.w_data, wr.w_strb}),
    .b_valid     (wr.b_valid),
    .b_tag       (wr.b_tag),
    .slot_busy   (slot_busy)
);
