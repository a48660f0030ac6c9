// Checker bound into the prefetcher of qh_sq
module qh_sq_fetch_chk
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid,
    input logic                  issue_in_ready,
    input logic                  work_push,
    input logic                  fast_push,
    input logic                  e1_go,
    input logic                  fast_valid,
    input logic                  fast_ready,
    input logic                  probe_clear,
    input logic                  work_in_ready,
    input logic                  rel_push,
    input logic                  release_in_ready,
    input logic                  r_valid,
    input logic [     FID_W-1:0] beat_fid,
    input logic [PF_FETCHES-1:0] fid_busy,
    input logic                  acq_valid,
    input logic                  ar_valid,
    input logic                  back_valid,
    input logic                  back_done,
    input logic                  back_rewind,
    input logic                  e1_rewind
);

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> issue_in_ready);

  a_work_room :
  assert property (@(posedge clk) disable iff (!rst_n) (work_push || fast_push) |-> work_in_ready);

  // Inline fast path: the item waits in its own register, goes ahead of E1, and is taken only for
  // an entry with no fetch in flight, so it cannot overtake an earlier WQE of its connection
  a_fast_room :
  assert property (@(posedge clk) disable iff (!rst_n) fast_valid |-> fast_ready);

  a_fast_after_fetches :
  assert property (@(posedge clk) disable iff (!rst_n) fast_valid |-> probe_clear);

  a_fast_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(fast_push && e1_go));

  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> release_in_ready);

  a_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> fid_busy[beat_fid]);

  // Every extra pin is taken before the read that needs it goes out
  a_acquire_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(acq_valid && ar_valid));

  // A give-back from qh_tx is answered in the next cycle, and its rewind never meets a recall
  a_back_answer :
  assert property (@(posedge clk) disable iff (!rst_n) back_valid |=> back_done);

  a_back_rewind_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(back_rewind && e1_rewind));

endmodule

bind qh_sq_fetch qh_sq_fetch_chk u_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       (req_valid),
    .issue_in_ready  (issue_in_ready),
    .work_push       (work_push),
    .fast_push       (fast_push),
    .e1_go           (e1_go),
    .fast_valid      (fast_valid),
    .fast_ready      (fast_ready),
    .probe_clear     (probe_clear),
    .work_in_ready   (work_in_ready),
    .rel_push        (rel_push),
    .release_in_ready(release_in_ready),
    .r_valid         (rd.r_valid),
    .beat_fid        (beat_fid),
    .fid_busy        (fid_busy),
    .acq_valid       (acq_valid),
    .ar_valid        (rd.ar_valid),
    .back_valid      (work.back_valid),
    .back_done       (work.back_done),
    .back_rewind     (back_rewind),
    .e1_rewind       (fetch_rewind)
);
