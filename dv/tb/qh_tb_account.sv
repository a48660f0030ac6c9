// Cycle account of the send side, printed at the end of throughput runs and of any run with +account
module qh_tb_account
  import qh_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,

    // qh_sq to qh_tx
    input logic work_valid,
    input logic work_ready,
    input logic sq_fetching,
    input logic sq_pending,

    // qh_tx
    input logic [        3:0] open_count,
    input logic [        4:0] slot_free_count,
    input logic [       15:0] slot_ready,
    input logic [N_PATHS-1:0] launch_granted,
    input logic [N_PATHS-1:0] stream_active,
    input logic [N_PATHS-1:0] s_valid,
    input logic [N_PATHS-1:0] s_ready,
    input logic [N_PATHS-1:0] path_up
);

  localparam int N_KINDS = 11;
  localparam int WINDOW = 1024;
  localparam int N_WINDOWS = 12;

  typedef enum int {
    K_SEND,
    K_LINK,
    K_STREAM,
    K_LAUNCH,
    K_GRANT,
    K_DATA,
    K_ADMIT,
    K_WORK,
    K_DOWN,
    K_BEFORE,
    K_AFTER
  } kind_e;

  string kind_name[N_KINDS] = '{
      "flit sent",
      "flit held, no link credit",
      "frame open, staging word not read yet",
      "frame granted, chain or start under way",
      "packet ready, not yet granted a path",
      "packets in slots, none ready (translation, AXI read)",
      "messages open, no packet in a slot (admission)",
      "no work item from the scheduler",
      "path down",
      "before the first frame of this path",
      "after the last frame of this path"
  };

  // Cycles are counted from the first flit of any path to the last flit of any path
  longint unsigned total[N_PATHS][N_KINDS];
  longint unsigned at_path_last[N_PATHS][N_KINDS];
  longint unsigned path_last[N_PATHS];
  bit path_seen[N_PATHS];
  longint unsigned busy_window[N_WINDOWS];
  longint unsigned sq_total[4];
  longint unsigned sq_at_last[4];
  longint unsigned cycle;
  longint unsigned first_flit;
  longint unsigned last_flit;
  longint unsigned sq_idle_first;
  longint unsigned sq_idle_last;
  longint unsigned sq_idle_longest;
  longint unsigned sq_idle_run;
  bit seen;
  bit enabled;
  bit pending_seen;

  initial begin
    string name;
    enabled = $test$plusargs("account") ||
        ($value$plusargs("test=%s", name) && (name == "throughput" || name == "loss_throughput"));
    seen = 0;
    pending_seen = 0;
    cycle = 0;
    sq_idle_longest = 0;
    sq_idle_run = 0;
    foreach (path_seen[p]) path_seen[p] = 0;
  end

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      cycle <= cycle + 1;
      if (!seen && (s_valid != '0)) begin
        seen = 1;
        first_flit = cycle;
      end

      if (seen) begin
        for (int p = 0; p < N_PATHS; p++) begin
          kind_e k;
          if (s_valid[p]) path_seen[p] = 1;
          if (!path_seen[p]) k = K_BEFORE;
          else if (!path_up[p]) k = K_DOWN;
          else if (s_valid[p] && s_ready[p]) k = K_SEND;
          else if (s_valid[p]) k = K_LINK;
          else if (stream_active[p]) k = K_STREAM;
          else if (launch_granted[p]) k = K_LAUNCH;
          else if (slot_ready != '0) k = K_GRANT;
          else if (slot_free_count != 5'd16) k = K_DATA;
          else if (open_count != '0) k = K_ADMIT;
          else k = K_WORK;
          total[p][k] = total[p][k] + 1;
          if (s_valid[p]) begin
            path_last[p] = cycle;
            at_path_last[p] = total[p];
          end
        end

        // qh_sq: item taken, item held by qh_tx, fetching, nothing to offer
        if (work_valid && work_ready) sq_total[0] = sq_total[0] + 1;
        else if (work_valid) sq_total[1] = sq_total[1] + 1;
        else if (sq_fetching) sq_total[2] = sq_total[2] + 1;
        else sq_total[3] = sq_total[3] + 1;

        if (!work_valid && !sq_fetching && (open_count == '0)) begin
          sq_idle_run = sq_idle_run + 1;
          if (sq_idle_run > sq_idle_longest) begin
            sq_idle_longest = sq_idle_run;
            sq_idle_last = cycle;
            sq_idle_first = cycle - sq_idle_run + 1;
          end
        end else begin
          sq_idle_run = 0;
        end

        if (s_valid != '0) begin
          last_flit = cycle;
          sq_at_last = sq_total;
        end
        if ((s_valid[0] && s_ready[0]) && ((cycle - first_flit) / WINDOW < N_WINDOWS))
          busy_window[(cycle-first_flit)/WINDOW]++;
      end

      if (sq_pending && !pending_seen) begin
        pending_seen = 1;
        $display("account node %0d: first pending connection at cycle %0d", NODE, cycle);
      end
    end
  end

  always @(qh_tb_pkg::account_report) begin
    if (enabled && seen) begin
      longint unsigned span;
      span = last_flit - first_flit + 1;
      $display("account node %0d: cycles %0d to %0d after reset (%0d), per path:", NODE,
               first_flit, last_flit, span);
      for (int k = 0; k < N_KINDS; k++) begin
        string line;
        line = $sformatf("  %-54s", kind_name[k]);
        for (int p = 0; p < N_PATHS; p++) begin
          longint unsigned n;
          n = (k == K_AFTER) ? (path_seen[p] ? last_flit - path_last[p] : 0) : at_path_last[p][k];
          line = {line, $sformatf(" %8d", n)};
        end
        $display("%s", line);
      end
      $display("  qh_sq: item taken %0d, held by qh_tx %0d, fetching %0d, nothing to offer %0d",
               sq_at_last[0], sq_at_last[1], sq_at_last[2], sq_at_last[3]);
      $display(
          "  longest run with nothing in qh_tx and nothing offered or fetched: %0d cycles (%0d to %0d)",
          sq_idle_longest, sq_idle_first, sq_idle_last);
      begin
        string line;
        line = "  path 0 flits per 1,024 cycles from the first:";
        for (int w = 0; w < N_WINDOWS; w++) line = {line, $sformatf(" %0d", busy_window[w])};
        $display("%s", line);
      end
    end
  end

endmodule

bind qh_tb_node qh_tb_account #(
    .NODE(NODE)
) u_account (
    .clk            (clk),
    .rst_n          (u_dut.rst_n),
    .work_valid     (u_dut.work.valid),
    .work_ready     (u_dut.work.ready),
    .sq_fetching    (u_dut.u_sq.fetches_used != '0),
    .sq_pending     (u_dut.u_sq.pending_any),
    .open_count     (4'(u_dut.u_tx.open_count)),
    .slot_free_count(5'(u_dut.u_tx.slot_free_count)),
    .slot_ready     (16'(u_dut.u_tx.slot_ready)),
    .launch_granted ({(u_dut.u_tx.u_launch.l1_valid && (u_dut.u_tx.u_launch.l1.path == 2'd3)) ||
                      (u_dut.u_tx.u_launch.head_valid && (u_dut.u_tx.u_launch.head.path == 2'd3)),
                     (u_dut.u_tx.u_launch.l1_valid && (u_dut.u_tx.u_launch.l1.path == 2'd2)) ||
                      (u_dut.u_tx.u_launch.head_valid && (u_dut.u_tx.u_launch.head.path == 2'd2)),
                     (u_dut.u_tx.u_launch.l1_valid && (u_dut.u_tx.u_launch.l1.path == 2'd1)) ||
                      (u_dut.u_tx.u_launch.head_valid && (u_dut.u_tx.u_launch.head.path == 2'd1)),
                     (u_dut.u_tx.u_launch.l1_valid && (u_dut.u_tx.u_launch.l1.path == 2'd0)) ||
                      (u_dut.u_tx.u_launch.head_valid && (u_dut.u_tx.u_launch.head.path == 2'd0))}),
    .stream_active  (u_dut.u_tx.stream_active),
    .s_valid        (u_dut.txpath.s_valid),
    .s_ready        (u_dut.txpath.s_ready),
    .path_up        (u_dut.txpath.path_up)
);
