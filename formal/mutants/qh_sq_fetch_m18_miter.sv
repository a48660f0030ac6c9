// qh_sq_fetch beside its copy with mutant M18 (reset value of f_beat), on shared inputs
module qh_sq_fetch_m18_miter
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    req_valid,
    input fetch_req_t              req,
    input logic                    acq_ready,
    input logic                    ar_ready,
    input logic                    r_valid,
    input logic [      AXI_DW-1:0] r_data,
    input logic [             1:0] r_resp,
    input logic                    r_last,
    input logic [CLIENT_TAG_W-1:0] r_tag,
    input logic                    emit_skip_valid,
    input logic [   WQE_IDX_W-1:0] emit_skip_index,
    input logic                    emit_conn_error,
    input logic                    emit_conn_blocked,
    input logic [     N_PATHS-1:0] pinned_down,
    input logic                    emit_hold,
    input logic                    release_ready,
    input logic                    fast_valid,
    input qh_work_t                fast_item,
    input logic [   CTX_IDX_W-1:0] probe_idx,
    input logic                    work_ready,
    input logic                    back_valid,
    input logic [   CTX_IDX_W-1:0] back_idx,
    input logic [   WQE_IDX_W-1:0] back_index,
    input logic [      PATH_W-1:0] back_path,
    input logic                    back_blocked,
    input logic                    back_error,
    input logic                    back_hold
);

  localparam int unsigned BEATS_W = 4;

  // Both copies power up in the same state, and reset is held in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Shared inputs
  qh_axi_rd_if rd_gold ();
  qh_axi_rd_if rd_gate ();
  qh_work_if work_gold ();
  qh_work_if work_gate ();

  assign rd_gold.ar_ready = ar_ready;
  assign rd_gold.r_valid = r_valid;
  assign rd_gold.r_data = r_data;
  assign rd_gold.r_resp = r_resp;
  assign rd_gold.r_last = r_last;
  assign rd_gold.r_tag = r_tag;
  assign rd_gate.ar_ready = ar_ready;
  assign rd_gate.r_valid = r_valid;
  assign rd_gate.r_data = r_data;
  assign rd_gate.r_resp = r_resp;
  assign rd_gate.r_last = r_last;
  assign rd_gate.r_tag = r_tag;
  assign work_gold.ready = work_ready;
  assign work_gate.ready = work_ready;
  assign work_gold.back_valid = back_valid;
  assign work_gold.back_idx = back_idx;
  assign work_gold.back_index = back_index;
  assign work_gold.back_path = back_path;
  assign work_gate.back_valid = back_valid;
  assign work_gate.back_idx = back_idx;
  assign work_gate.back_index = back_index;
  assign work_gate.back_path = back_path;

  // Outputs of the two copies
  typedef struct packed {
    logic [PF_W:0]         places_used;
    logic [FID_W:0]        fetches_used;
    logic                  acq_valid;
    logic [CTX_IDX_W-1:0]  acq_idx;
    logic                  emit_valid;
    logic [CTX_IDX_W-1:0]  emit_idx;
    logic [WQE_IDX_W-1:0]  emit_index;
    logic                  emit_load;
    logic [CTX_IDX_W-1:0]  emit_load_idx;
    logic                  emit_writes_group;
    logic                  skip_set;
    logic                  skip_clear;
    logic [WQE_IDX_W-1:0]  skip_index;
    logic                  fetch_rewind;
    logic                  debt_add;
    logic [DEBT_W-1:0]     debt_units;
    logic                  release_valid;
    logic [CTX_IDX_W-1:0]  release_idx;
    logic                  fast_ready;
    logic                  probe_clear;
    logic                  ar_valid;
    logic [AXI_AW-1:0]     ar_addr;
    logic [AXI_LENW-1:0]   ar_len;
    logic [CLIENT_TAG_W-1:0] ar_tag;
    logic                  work_valid;
    qh_work_t              work_item;
    logic                  back_rewind;
    logic                  back_done;
    logic                  back_ok;
  } outputs_t;

  outputs_t out_gold;
  outputs_t out_gate;

  qh_sq_fetch u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req              (req),
      .places_used      (out_gold.places_used),
      .fetches_used     (out_gold.fetches_used),
      .acq_valid        (out_gold.acq_valid),
      .acq_idx          (out_gold.acq_idx),
      .acq_ready        (acq_ready),
      .rd               (rd_gold),
      .emit_valid       (out_gold.emit_valid),
      .emit_idx         (out_gold.emit_idx),
      .emit_index       (out_gold.emit_index),
      .emit_load        (out_gold.emit_load),
      .emit_load_idx    (out_gold.emit_load_idx),
      .emit_skip_valid  (emit_skip_valid),
      .emit_skip_index  (emit_skip_index),
      .emit_conn_error  (emit_conn_error),
      .emit_conn_blocked(emit_conn_blocked),
      .pinned_down      (pinned_down),
      .emit_writes_group(out_gold.emit_writes_group),
      .emit_hold        (emit_hold),
      .skip_set         (out_gold.skip_set),
      .skip_clear       (out_gold.skip_clear),
      .skip_index       (out_gold.skip_index),
      .fetch_rewind     (out_gold.fetch_rewind),
      .back_blocked     (back_blocked),
      .back_error       (back_error),
      .back_hold        (back_hold),
      .back_rewind      (out_gold.back_rewind),
      .debt_add         (out_gold.debt_add),
      .debt_units       (out_gold.debt_units),
      .release_valid    (out_gold.release_valid),
      .release_idx      (out_gold.release_idx),
      .release_ready    (release_ready),
      .fast_valid       (fast_valid),
      .fast_item        (fast_item),
      .fast_ready       (out_gold.fast_ready),
      .probe_idx        (probe_idx),
      .probe_clear      (out_gold.probe_clear),
      .work             (work_gold)
  );

  qh_sq_fetch_mutant u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req              (req),
      .places_used      (out_gate.places_used),
      .fetches_used     (out_gate.fetches_used),
      .acq_valid        (out_gate.acq_valid),
      .acq_idx          (out_gate.acq_idx),
      .acq_ready        (acq_ready),
      .rd               (rd_gate),
      .emit_valid       (out_gate.emit_valid),
      .emit_idx         (out_gate.emit_idx),
      .emit_index       (out_gate.emit_index),
      .emit_load        (out_gate.emit_load),
      .emit_load_idx    (out_gate.emit_load_idx),
      .emit_skip_valid  (emit_skip_valid),
      .emit_skip_index  (emit_skip_index),
      .emit_conn_error  (emit_conn_error),
      .emit_conn_blocked(emit_conn_blocked),
      .pinned_down      (pinned_down),
      .emit_writes_group(out_gate.emit_writes_group),
      .emit_hold        (emit_hold),
      .skip_set         (out_gate.skip_set),
      .skip_clear       (out_gate.skip_clear),
      .skip_index       (out_gate.skip_index),
      .fetch_rewind     (out_gate.fetch_rewind),
      .back_blocked     (back_blocked),
      .back_error       (back_error),
      .back_hold        (back_hold),
      .back_rewind      (out_gate.back_rewind),
      .debt_add         (out_gate.debt_add),
      .debt_units       (out_gate.debt_units),
      .release_valid    (out_gate.release_valid),
      .release_idx      (out_gate.release_idx),
      .release_ready    (release_ready),
      .fast_valid       (fast_valid),
      .fast_item        (fast_item),
      .fast_ready       (out_gate.fast_ready),
      .probe_idx        (probe_idx),
      .probe_clear      (out_gate.probe_clear),
      .work             (work_gate)
  );

  assign out_gold.ar_valid = rd_gold.ar_valid;
  assign out_gold.ar_addr = rd_gold.ar_addr;
  assign out_gold.ar_len = rd_gold.ar_len;
  assign out_gold.ar_tag = rd_gold.ar_tag;
  assign out_gold.work_valid = work_gold.valid;
  assign out_gold.work_item = work_gold.item;
  assign out_gold.back_done = work_gold.back_done;
  assign out_gold.back_ok = work_gold.back_ok;
  assign out_gate.ar_valid = rd_gate.ar_valid;
  assign out_gate.ar_addr = rd_gate.ar_addr;
  assign out_gate.ar_len = rd_gate.ar_len;
  assign out_gate.ar_tag = rd_gate.ar_tag;
  assign out_gate.work_valid = work_gate.valid;
  assign out_gate.work_item = work_gate.item;
  assign out_gate.back_done = work_gate.back_done;
  assign out_gate.back_ok = work_gate.back_ok;

  // AXI rule of the read port: a beat comes only for a read that was issued and still has beats
  // to come. A reset closes every open read, because the master shim in qh_host takes and drops
  // the data of reads issued before it.
  logic [PF_FETCHES-1:0][BEATS_W-1:0] beats_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
    end else begin
      for (int t = 0; t < PF_FETCHES; t++) begin
        beats_left[t] <= beats_left[t] +
            ((ar_ready && rd_gold.ar_valid && (rd_gold.ar_tag == CLIENT_TAG_W'(t))) ?
             BEATS_W'(rd_gold.ar_len) + 1'b1 : '0) -
            BEATS_W'(r_valid && (r_tag == CLIENT_TAG_W'(t)));
      end
    end
  end

  // Requests as qh_sq makes them: 1 to 4 WQEs, only with a free fetch, so a fetch has at most
  // four beats open and the count cannot wrap
  always_comb begin
    if (!started) assume (!rst_n);
    if (req_valid) begin
      assume ((req.count != '0) && (req.count <= BURST_W'(MAX_BURST)));
      assume (u_gold.fetches_used < (FID_W + 1)'(PF_FETCHES));
    end
    if (r_valid) begin
      assume (r_tag < CLIENT_TAG_W'(PF_FETCHES));
      assume (beats_left[r_tag[FID_W-1:0]] != '0);
    end
  end

  // Fetches given a table entry since reset, whose f_beat has been cleared in both copies
  logic [PF_FETCHES-1:0] taken;

  always_ff @(posedge clk) begin
    if (!rst_n) taken <= '0;
    else if (req_valid) taken[u_gold.new_fid] <= 1'b1;
  end

  // Every register of the two copies but f_beat
  logic same_state;

  always_comb begin
    same_state = (u_gold.fid_busy == u_gate.fid_busy) &&
        (u_gold.f_conn == u_gate.f_conn) &&
        (u_gold.f_idx == u_gate.f_idx) &&
        (u_gold.f_ro == u_gate.f_ro) &&
        (u_gold.f_start == u_gate.f_start) &&
        (u_gold.f_count == u_gate.f_count) &&
        (u_gold.f_base == u_gate.f_base) &&
        (u_gold.p_arrived == u_gate.p_arrived) &&
        (u_gold.p_error == u_gate.p_error) &&
        (u_gold.p_last == u_gate.p_last) &&
        (u_gold.p_fid == u_gate.p_fid) &&
        (u_gold.p_index == u_gate.p_index) &&
        (u_gold.head == u_gate.head) &&
        (u_gold.tail == u_gate.tail) &&
        (u_gold.places_used == u_gate.places_used) &&
        (u_gold.fetches_used == u_gate.fetches_used) &&
        (u_gold.e1_valid == u_gate.e1_valid) &&
        (u_gold.e1_place == u_gate.e1_place) &&
        (u_gold.e1_fid == u_gate.e1_fid) &&
        (u_gold.e1_fresh == u_gate.e1_fresh) &&
        (u_gold.wqe_kept == u_gate.wqe_kept) &&
        (u_gold.f_recalled == u_gate.f_recalled) &&
        (u_gold.u_wqe_ram.g_model.read_q == u_gate.u_wqe_ram.g_model.read_q) &&
        (u_gold.fast_q_valid == u_gate.fast_q_valid) &&
        (u_gold.fast_q == u_gate.fast_q) &&
        (u_gold.fstate == u_gate.fstate) &&
        (u_gold.cur_fid == u_gate.cur_fid) &&
        (u_gold.acq_left == u_gate.acq_left) &&
        (u_gold.cur_addr == u_gate.cur_addr) &&
        (u_gold.u_wqe_ram.rd_data == u_gate.u_wqe_ram.rd_data) &&
        (u_gold.u_issue_fifo.wr_ptr == u_gate.u_issue_fifo.wr_ptr) &&
        (u_gold.u_issue_fifo.rd_ptr == u_gate.u_issue_fifo.rd_ptr) &&
        (u_gold.u_issue_fifo.count == u_gate.u_issue_fifo.count) &&
        (u_gold.u_work_fifo.wr_ptr == u_gate.u_work_fifo.wr_ptr) &&
        (u_gold.u_work_fifo.rd_ptr == u_gate.u_work_fifo.rd_ptr) &&
        (u_gold.u_work_fifo.count == u_gate.u_work_fifo.count) &&
        (u_gold.u_release_fifo.wr_ptr == u_gate.u_release_fifo.wr_ptr) &&
        (u_gold.u_release_fifo.rd_ptr == u_gate.u_release_fifo.rd_ptr) &&
        (u_gold.u_release_fifo.count == u_gate.u_release_fifo.count) &&
        (work_gold.back_done == work_gate.back_done) && (work_gold.back_ok == work_gate.back_ok);
    for (int k = 0; k < PF_SLOTS; k++) begin
      same_state = same_state &&
          (u_gold.u_wqe_ram.g_model.mem[k] == u_gate.u_wqe_ram.g_model.mem[k]);
    end
    for (int k = 0; k < PF_FETCHES; k++) begin
      same_state = same_state && (u_gold.u_issue_fifo.mem[k] == u_gate.u_issue_fifo.mem[k]);
    end
    for (int k = 0; k < 2; k++) begin
      same_state = same_state && (u_gold.u_work_fifo.mem[k] == u_gate.u_work_fifo.mem[k]);
    end
    for (int k = 0; k < 4; k++) begin
      same_state = same_state && (u_gold.u_release_fifo.mem[k] == u_gate.u_release_fifo.mem[k]);
    end
  end

  // Fetches that have not been given an entry since reset hold no read, queued or issued
  logic [PF_FETCHES-1:0] queued;

  always_comb begin
    queued = '0;
    for (int k = 0; k < PF_FETCHES; k++) begin
      if ({1'b0, FID_W'(k - int'(u_gold.u_issue_fifo.rd_ptr))} < u_gold.u_issue_fifo.count) begin
        queued[u_gold.u_issue_fifo.mem[k]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (same_state);
      assume (u_gold.f_beat == u_gate.f_beat);
    end else begin
      assert (same_state);
      assert (u_gold.u_issue_fifo.count <= (FID_W + 1)'(PF_FETCHES));
      assert (u_gold.u_issue_fifo.wr_ptr ==
              FID_W'(u_gold.u_issue_fifo.rd_ptr + u_gold.u_issue_fifo.count));
      for (int t = 0; t < PF_FETCHES; t++) begin
        if (taken[t]) assert (u_gold.f_beat[t] == u_gate.f_beat[t]);
        else begin
          assert (beats_left[t] == '0);
          assert (!queued[t]);
          assert (!((u_gold.fstate != 2'd0) && (u_gold.cur_fid == FID_W'(t))));
        end
      end
    end
  end

  // Every output
  always_comb begin
    if (started) assert (out_gold == out_gate);
  end

endmodule
