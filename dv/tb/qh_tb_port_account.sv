// Cycle account of one node taken at its ports, printed at the end of tx_throughput and of any run
// with +port_account
module qh_tb_port_account
  import qh_pkg::*;
  import qh_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [N_LINKS-1:0] tx_valid,
    input logic [N_LINKS-1:0] tx_ready,
    input logic [N_LINKS-1:0] tx_ctrl,

    input logic                arvalid,
    input logic                arready,
    input logic [AXI_LENW-1:0] arlen,
    input logic                rvalid,
    input logic                rready,
    input logic                rlast
);

  localparam int WINDOW = 16384;
  localparam int N_WINDOWS = 64;

  typedef enum int {
    L_SENT,
    L_IDLE_CREDIT,
    L_IDLE_NO_CREDIT
  } link_kind_e;

  bit enabled;
  bit seen;
  longint unsigned cycle;
  longint unsigned first_flit;
  longint unsigned last_flit;

  // Per link, counted from the first data flit of the node and kept as of its last one
  longint unsigned link_total[N_LINKS][3];
  longint unsigned link_at_last[N_LINKS][3];

  // AXI reads: bursts and beats asked for and not yet returned
  int bursts_open;
  int beats_open;
  int bursts_max;
  int beats_max;
  longint unsigned bursts_sum;
  longint unsigned beats_sum;
  longint unsigned bursts_at_last;
  longint unsigned beats_at_last;
  longint unsigned r_beats;
  longint unsigned ar_count;
  longint unsigned window_bursts[N_WINDOWS];
  longint unsigned window_beats[N_WINDOWS];
  longint unsigned window_r[N_WINDOWS];
  longint unsigned window_cycles[N_WINDOWS];

  initial begin
    string name;
    enabled = NODE == 0 &&
        ($test$plusargs("port_account") || ($value$plusargs("test=%s", name) && name == "tx_throughput"));
    seen = 0;
    cycle = 0;
    bursts_open = 0;
    beats_open = 0;
  end

  // Credit left on the request VC of link l, as the link partner has given it
  function automatic int credit_of(int l);
    qh_tb_lane_pkg::qh_lane_group g;
    g = qh_tb_lane_pkg::group_of(NODE);
    if (!g.in_announced_valid[l]) return 0;
    return int'(CREDIT_W'(g.in_announced[l][VC_REQ] - g.in_charged[l][VC_REQ]));
  endfunction

  // A link is idle with credit when it could start a frame of the largest payload
  function automatic int frame_credit();
    return int'(frame_flits(PLEN_W'(1 << qh_tb_pkg::model.nodes[NODE].max_payload_log2), 2'd0));
  endfunction

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      bit data_flit;
      cycle <= cycle + 1;
      data_flit = (tx_valid & tx_ready & ~tx_ctrl) != '0;
      if (!seen && data_flit) begin
        seen = 1;
        first_flit = cycle;
      end

      if (seen) begin
        int w;
        for (int l = 0; l < N_LINKS; l++) begin
          link_kind_e k;
          if (tx_valid[l] && tx_ready[l] && !tx_ctrl[l]) k = L_SENT;
          else if (credit_of(l) >= frame_credit()) k = L_IDLE_CREDIT;
          else k = L_IDLE_NO_CREDIT;
          link_total[l][k] = link_total[l][k] + 1;
        end
        bursts_sum += longint'(bursts_open);
        beats_sum += longint'(beats_open);
        if (data_flit) begin
          last_flit = cycle;
          link_at_last = link_total;
          bursts_at_last = bursts_sum;
          beats_at_last = beats_sum;
        end

        w = int'((cycle - first_flit) / WINDOW);
        if (w < N_WINDOWS) begin
          window_cycles[w]++;
          window_bursts[w] += longint'(bursts_open);
          window_beats[w] += longint'(beats_open);
          if (rvalid && rready) window_r[w]++;
        end
      end

      // Reads counted from reset, so that the first flit finds the reads already open
      if (arvalid && arready) begin
        bursts_open++;
        beats_open += int'(arlen) + 1;
        ar_count++;
      end
      if (rvalid && rready) begin
        beats_open--;
        r_beats++;
        if (rlast) bursts_open--;
      end
      if (bursts_open > bursts_max) bursts_max = bursts_open;
      if (beats_open > beats_max) beats_max = beats_open;
    end
  end

  always @(qh_tb_pkg::account_report) begin
    if (enabled && seen) begin
      longint unsigned span;
      int windows;
      string names[3] = '{"data flit sent", "idle with credit", "idle without credit"};
      span = last_flit - first_flit + 1;
      $display("port account node %0d: cycles %0d to %0d after reset (%0d)", NODE, first_flit,
               last_flit, span);
      $display("  link cycles (idle with credit: at least %0d flits of request credit)",
               frame_credit());
      for (int k = 0; k < 3; k++) begin
        string line;
        line = $sformatf("    %-22s", names[k]);
        for (int l = 0; l < N_LINKS; l++)
          line = {line, $sformatf(" %8d (%5.1f %%)", link_at_last[l][k],
                                  100.0 * real'(link_at_last[l][k]) / real'(span))};
        $display("%s", line);
      end
      $display("  AXI reads: %0d bursts and %0d beats in all, open on average %.1f bursts and %.1f beats, at most %0d and %0d",
               ar_count, r_beats, real'(bursts_at_last) / real'(span),
               real'(beats_at_last) / real'(span), bursts_max, beats_max);
      windows = int'((last_flit - first_flit) / WINDOW) + 1;
      if (windows > N_WINDOWS) windows = N_WINDOWS;
      $display("  per %0d cycles from the first flit: mean bursts open, mean beats open, R beats",
               WINDOW);
      for (int w = 0; w < windows; w++)
        $display("    %3d: %6.1f %7.1f %6d", w, real'(window_bursts[w]) / real'(window_cycles[w]),
                 real'(window_beats[w]) / real'(window_cycles[w]), window_r[w]);
    end
  end

endmodule

bind qh_tb_node qh_tb_port_account #(
    .NODE(NODE)
) u_port_account (
    .clk     (clk),
    .rst_n   (rst_n),
    .tx_valid(tx_valid),
    .tx_ready(tx_ready),
    .tx_ctrl (tx_ctrl),
    .arvalid (arvalid),
    .arready (arready),
    .arlen   (arlen),
    .rvalid  (rvalid),
    .rready  (rready),
    .rlast   (rlast)
);
