// Transmit resources of one node per window of cycles, printed as the windows end in any run with
// +window_account. Windows end where the cycle count is +window_phase modulo +window_len.
module qh_tb_window_account
  import qh_pkg::*;
  import qh_tx_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,

    // Intake
    input logic                          work_valid,
    input logic                          work_ready,
    input logic       [CONN_W-1:0]       work_conn,
    input logic       [  MSGS-1:0][ 2:0] msg_state,
    input qh_tx_msg_t [  MSGS-1:0]       msg,
    input logic                          msg_valid,
    input logic                          msg_ready,
    input logic                          msg_resp_valid,
    input logic                          msg_resp_ok,
    input logic                          adm_resp_valid,
    input logic                          adm_resp_ok,
    input logic       [ADM_CNT_W-1:0]    adm_count,
    input logic                          emit_valid,

    // Slots and staging
    input logic       [SLOTS-1:0][2:0] slot_state,
    input qh_tx_pkt_t                  pkt_table [SLOTS],
    input logic       [CHUNK_W-1:0]    free_count,

    // Resends
    input logic rtx_valid,
    input logic rtx_ready,
    input logic rtx_emit,

    // Grants and streams
    input logic               req_valid,
    input logic               req_ready,
    input logic [N_PATHS-1:0] req_paths,
    input logic [N_PATHS-1:0] s_valid,
    input logic [N_PATHS-1:0] s_ready,
    input logic [N_PATHS-1:0] path_up,

    // Host reads of the payload
    input logic rd_ar_valid,
    input logic rd_ar_ready,
    input logic rd_r_valid,

    // Acknowledgments in and out, placements
    input logic              ack_valid,
    input logic              ack_ready,
    input logic              ack_nak,
    input logic              ackreq_valid,
    input logic              ackreq_ready,
    input logic              placed_valid,
    input logic              placed_ready,
    input logic [       3:0] rel_op,
    input logic [N_LINKS-1:0] rx_valid,

    // Launch pick and chunk claim
    input logic cand_valid,
    input logic take_valid,
    input logic claiming,
    input logic claim_take,
    input logic [N_PATHS-1:0] usable_paths,
    input logic sq_ar,
    input logic block_valid,
    input logic unblock_valid,

    // Launch request register and path state
    input logic                    l0_valid,
    input logic [SLOT_W-1:0]       l0_slot,
    input logic                    l0_ack,
    input logic [N_PATHS-1:0][1:0] granted,
    input logic [N_PATHS-1:0][1:0] link_frames,
    input logic [N_PATHS-1:0]      stream_active,
    input logic [N_PATHS-1:0]      stream_waiting,
    input logic                    pend_head_valid,
    input logic                    pend_go
);

  localparam int OPS = 14;

  bit enabled;
  int window_len;
  int window_phase;
  int watch_conn;
  longint unsigned span;

  // Sums over the window
  longint unsigned fills;
  longint unsigned fill_watch;
  longint unsigned work_stall;
  longint unsigned entries;
  longint unsigned entries_watch;
  longint unsigned starts_ok;
  longint unsigned starts_refused;
  longint unsigned adm_ok;
  longint unsigned adm_refused;
  longint unsigned adm_waiting;
  longint unsigned emits;
  longint unsigned slots_used;
  longint unsigned slots_watch;
  longint unsigned slots_state[6];
  longint unsigned chunks_free;
  longint unsigned rtx_waiting;
  longint unsigned rtx_taken;
  longint unsigned rtx_emits;
  longint unsigned req_waiting;
  longint unsigned req_watch;
  longint unsigned grants;
  longint unsigned flits[N_PATHS];
  longint unsigned ar_count;
  longint unsigned r_beats;
  longint unsigned acks_in;
  longint unsigned naks_in;
  longint unsigned acks_out;
  longint unsigned placed;
  longint unsigned ops[OPS];
  longint unsigned rx_flits[N_LINKS];
  longint unsigned cand_wait;
  longint unsigned takes;
  longint unsigned claim_busy;
  longint unsigned claim_stall;
  longint unsigned sq_reads;
  longint unsigned blocks;
  longint unsigned unblocks;
  longint unsigned l0_watch;
  longint unsigned l0_other;
  longint unsigned l0_ack_cycles;
  longint unsigned granted_sum[N_PATHS];
  longint unsigned frames_sum[N_PATHS];
  longint unsigned active_sum[N_PATHS];
  longint unsigned waiting_sum[N_PATHS];
  longint unsigned head_stuck;

  function automatic void clear();
    fills = 0;
    fill_watch = 0;
    work_stall = 0;
    entries = 0;
    entries_watch = 0;
    starts_ok = 0;
    starts_refused = 0;
    adm_ok = 0;
    adm_refused = 0;
    adm_waiting = 0;
    emits = 0;
    slots_used = 0;
    slots_watch = 0;
    foreach (slots_state[i]) slots_state[i] = 0;
    chunks_free = 0;
    rtx_waiting = 0;
    rtx_taken = 0;
    rtx_emits = 0;
    req_waiting = 0;
    req_watch = 0;
    grants = 0;
    foreach (flits[i]) flits[i] = 0;
    ar_count = 0;
    r_beats = 0;
    acks_in = 0;
    naks_in = 0;
    acks_out = 0;
    placed = 0;
    foreach (ops[i]) ops[i] = 0;
    foreach (rx_flits[i]) rx_flits[i] = 0;
    cand_wait = 0;
    takes = 0;
    claim_busy = 0;
    claim_stall = 0;
    sq_reads = 0;
    blocks = 0;
    unblocks = 0;
    l0_watch = 0;
    l0_other = 0;
    l0_ack_cycles = 0;
    foreach (granted_sum[i]) granted_sum[i] = 0;
    foreach (frames_sum[i]) frames_sum[i] = 0;
    foreach (active_sum[i]) active_sum[i] = 0;
    foreach (waiting_sum[i]) waiting_sum[i] = 0;
    head_stuck = 0;
  endfunction

  initial begin
    enabled = $test$plusargs("window_account");
    if (!$value$plusargs("window_len=%d", window_len)) window_len = 1000;
    if (!$value$plusargs("window_phase=%d", window_phase)) window_phase = 0;
    if (!$value$plusargs("window_conn=%d", watch_conn)) watch_conn = -1;
    span = 0;
    clear();
  end

  function automatic real per(longint unsigned sum);
    return real'(sum) / real'(span);
  endfunction

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      int open;
      int used;
      span++;

      if (work_valid && work_ready) begin
        fills++;
        if (int'(work_conn) == watch_conn) fill_watch++;
      end
      if (work_valid && !work_ready) work_stall++;
      open = 0;
      for (int e = 0; e < MSGS; e++) begin
        if (msg_state[e] != '0) begin
          open++;
          if (int'(msg[e].conn) == watch_conn) entries_watch++;
        end
      end
      entries += longint'(open);
      if (msg_resp_valid && msg_resp_ok) starts_ok++;
      if (msg_resp_valid && !msg_resp_ok) starts_refused++;
      if (adm_resp_valid && adm_resp_ok) adm_ok++;
      if (adm_resp_valid && !adm_resp_ok) adm_refused++;
      adm_waiting += longint'(adm_count);
      if (emit_valid) emits++;

      used = 0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_state[s] != '0) begin
          used++;
          if (int'(pkt_table[s].conn) == watch_conn) slots_watch++;
        end
        if (int'(slot_state[s]) < 6) slots_state[int'(slot_state[s])]++;
      end
      slots_used += longint'(used);
      chunks_free += longint'(free_count);

      if (rtx_valid && !rtx_ready) rtx_waiting++;
      if (rtx_valid && rtx_ready) rtx_taken++;
      if (rtx_emit) rtx_emits++;
      if (req_valid && !req_ready) begin
        req_waiting++;
        if ((req_paths & ~path_up) != '0) req_watch++;
      end
      if (req_valid && req_ready) grants++;
      for (int p = 0; p < N_PATHS; p++) if (s_valid[p] && s_ready[p]) flits[p]++;
      if (rd_ar_valid && rd_ar_ready) ar_count++;
      if (rd_r_valid) r_beats++;
      if (ack_valid && ack_ready) begin
        acks_in++;
        if (ack_nak) naks_in++;
      end
      if (ackreq_valid && ackreq_ready) acks_out++;
      if (placed_valid && placed_ready) placed++;
      if (int'(rel_op) < OPS) ops[int'(rel_op)]++;
      for (int l = 0; l < N_LINKS; l++) if (rx_valid[l]) rx_flits[l]++;

      if (cand_valid && !take_valid) cand_wait++;
      if (take_valid) takes++;
      if (claiming) claim_busy++;
      if (claiming && !claim_take) claim_stall++;
      if (sq_ar) sq_reads++;
      if (block_valid) blocks++;
      if (unblock_valid) unblocks++;
      if (l0_valid && l0_ack) l0_ack_cycles++;
      else if (l0_valid && int'(pkt_table[l0_slot].conn) == watch_conn) l0_watch++;
      else if (l0_valid) l0_other++;
      for (int p = 0; p < N_PATHS; p++) begin
        granted_sum[p] += longint'(granted[p]);
        frames_sum[p] += longint'(link_frames[p]);
        active_sum[p] += longint'(stream_active[p]);
        waiting_sum[p] += longint'(stream_waiting[p]);
      end
      if (pend_head_valid && !pend_go) head_stuck++;

      if (int'(qh_model_pkg::cycle % longint'(window_len)) == window_phase) begin
        string slots_now;
        string entries_now;
        slots_now = "";
        entries_now = "";
        for (int s = 0; s < SLOTS; s++)
          if (slot_state[s] != '0)
            slots_now = {slots_now, $sformatf(" %0d:%0d%s", pkt_table[s].conn, slot_state[s],
                                              pkt_table[s].retrans ? "r" : "")};
        for (int e = 0; e < MSGS; e++)
          if (msg_state[e] != '0)
            entries_now = {entries_now, $sformatf(" %0d:%0d", msg[e].conn, msg_state[e])};
        $display("window node %0d @%0d launch cand waiting %0d takes %0d usable %b claim busy %0d stalled %0d sq reads %0d block %0d unblock %0d",
                 NODE, qh_model_pkg::cycle, cand_wait, takes, usable_paths, claim_busy,
                 claim_stall, sq_reads, blocks, unblocks);
        $display("window node %0d @%0d l0 watched %0d other %0d ack %0d pend head stuck %0d granted %.2f %.2f %.2f %.2f link frames %.2f %.2f %.2f %.2f active %.2f %.2f %.2f %.2f waiting %.2f %.2f %.2f %.2f",
                 NODE, qh_model_pkg::cycle, l0_watch, l0_other, l0_ack_cycles, head_stuck,
                 per(granted_sum[0]), per(granted_sum[1]), per(granted_sum[2]),
                 per(granted_sum[3]), per(frames_sum[0]), per(frames_sum[1]),
                 per(frames_sum[2]), per(frames_sum[3]), per(active_sum[0]),
                 per(active_sum[1]), per(active_sum[2]), per(active_sum[3]),
                 per(waiting_sum[0]), per(waiting_sum[1]), per(waiting_sum[2]),
                 per(waiting_sum[3]));
        $display("window node %0d @%0d slots now%s entries now%s", NODE, qh_model_pkg::cycle,
                 slots_now, entries_now);
        $display("window node %0d @%0d up %b intake: work %0d (%0d watched) stall %0d entries %.1f (%.1f watched) start %0d refused %0d adm %0d refused %0d wait %.1f emit %0d",
                 NODE, qh_model_pkg::cycle, path_up, fills, fill_watch, work_stall, per(entries),
                 per(entries_watch), starts_ok, starts_refused, adm_ok, adm_refused,
                 per(adm_waiting), emits);
        $display("window node %0d @%0d slots %.1f (%.1f watched) alloc %.1f claim %.1f fetch %.1f ready %.1f launch %.1f free chunks %.1f rtx taken %0d emitted %0d wait %0d",
                 NODE, qh_model_pkg::cycle, per(slots_used), per(slots_watch),
                 per(slots_state[1]), per(slots_state[2]), per(slots_state[3]),
                 per(slots_state[4]), per(slots_state[5]), per(chunks_free), rtx_taken,
                 rtx_emits, rtx_waiting);
        $display("window node %0d @%0d req wait %0d (%0d down) grants %0d flits %0d %0d %0d %0d ar %0d r %0d ack in %0d nak %0d out %0d placed %0d rx %0d %0d %0d %0d",
                 NODE, qh_model_pkg::cycle, req_waiting, req_watch, grants, flits[0], flits[1],
                 flits[2], flits[3], ar_count, r_beats, acks_in, naks_in, acks_out, placed,
                 rx_flits[0], rx_flits[1], rx_flits[2], rx_flits[3]);
        $display("window node %0d @%0d rel ops gather %0d fill %0d ack %0d answer %0d progress %0d lerr %0d complete %0d resend %0d wheel %0d chain %0d adm %0d msg %0d hold %0d idle %0d",
                 NODE, qh_model_pkg::cycle, ops[1], ops[2], ops[3], ops[4], ops[5], ops[6], ops[7],
                 ops[8], ops[9], ops[10], ops[11], ops[12], ops[13], ops[0]);
        span = 0;
        clear();
      end
    end
  end

endmodule

bind qh_tb_node qh_tb_window_account #(
    .NODE(NODE)
) u_window_account (
    .clk           (clk),
    .rst_n         (rst_n),
    .work_valid    (u_dut.work.valid),
    .work_ready    (u_dut.work.ready),
    .work_conn     (u_dut.work.item.conn),
    .msg_state     (u_dut.u_tx.u_seg.state),
    .msg           (u_dut.u_tx.u_seg.msg),
    .msg_valid     (u_dut.rel_tx.msg_valid),
    .msg_ready     (u_dut.rel_tx.msg_ready),
    .msg_resp_valid(u_dut.rel_tx.msg_resp_valid),
    .msg_resp_ok   (u_dut.rel_tx.msg_resp_ok),
    .adm_resp_valid(u_dut.rel_tx.adm_resp_valid),
    .adm_resp_ok   (u_dut.rel_tx.adm_resp_ok),
    .adm_count     (u_dut.u_tx.u_seg.adm_count),
    .emit_valid    (u_dut.u_tx.seg_emit_valid),
    .slot_state    (u_dut.u_tx.u_slots.state),
    .pkt_table     (u_dut.u_tx.pkt_table),
    .free_count    (u_dut.u_tx.u_stage.free_count),
    .rtx_valid     (u_dut.rel_tx.rtx_valid),
    .rtx_ready     (u_dut.rel_tx.rtx_ready),
    .rtx_emit      (u_dut.u_tx.rtx_emit_valid),
    .req_valid     (u_dut.txpath.req_valid),
    .req_ready     (u_dut.txpath.req_ready),
    .req_paths     (u_dut.txpath.req_paths),
    .s_valid       (u_dut.txpath.s_valid),
    .s_ready       (u_dut.txpath.s_ready),
    .path_up       (u_dut.txpath.path_up),
    .rd_ar_valid   (u_dut.rd_tx.ar_valid),
    .rd_ar_ready   (u_dut.rd_tx.ar_ready),
    .rd_r_valid    (u_dut.rd_tx.r_valid),
    .ack_valid     (u_dut.ack.valid),
    .ack_ready     (u_dut.ack.ready),
    .ack_nak       (u_dut.ack.nak),
    .ackreq_valid  (u_dut.ackreq.valid),
    .ackreq_ready  (u_dut.ackreq.ready),
    .placed_valid  (u_dut.placed.valid),
    .placed_ready  (u_dut.placed.ready),
    .rel_op        (u_dut.u_rel.d_req.op),
    .rx_valid      (rx_valid),
    .cand_valid    (u_dut.u_tx.cand_valid),
    .take_valid    (u_dut.u_tx.take_valid),
    .claiming      (u_dut.u_tx.u_stage.claiming),
    .claim_take    (u_dut.u_tx.u_stage.claim_take),
    .usable_paths  (u_dut.u_tx.usable_paths),
    .sq_ar         (u_dut.rd_sq.ar_valid && u_dut.rd_sq.ar_ready),
    .block_valid   (u_dut.sq_rel.block_valid),
    .unblock_valid (u_dut.sq_rel.unblock_valid),
    .l0_valid      (u_dut.u_tx.u_launch.l0_valid),
    .l0_slot       (u_dut.u_tx.u_launch.l0.slot),
    .l0_ack        (u_dut.u_tx.u_launch.l0.is_ack),
    .granted       (u_dut.u_tx.u_launch.granted),
    .link_frames   (u_dut.u_link.u_grant.frames),
    .stream_active (u_dut.u_tx.stream_active),
    .stream_waiting(u_dut.u_tx.stream_waiting),
    .pend_head_valid(u_dut.u_tx.u_launch.head_valid),
    .pend_go       (u_dut.u_tx.u_launch.go)
);
