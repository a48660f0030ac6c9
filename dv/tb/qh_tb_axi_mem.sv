// Host memory behind the AXI4 master of one node
module qh_tb_axi_mem
  import qh_pkg::*;
  import qh_model_pkg::*;
  import qh_tb_pkg::*;
#(
    parameter int NODE = 0,
    parameter bit UNIQUE_IDS = 0
) (
    input logic clk,
    input logic por_n,

    input  logic [ AXI_IDW-1:0] awid,
    input  logic [  AXI_AW-1:0] awaddr,
    input  logic [AXI_LENW-1:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  AXI_DW-1:0] wdata,
    input  logic [  AXI_SW-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [ AXI_IDW-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [ AXI_IDW-1:0] arid,
    input  logic [  AXI_AW-1:0] araddr,
    input  logic [AXI_LENW-1:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [ AXI_IDW-1:0] rid,
    output logic [  AXI_DW-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  class qh_axi_txn;
    int id;
    longint unsigned addr;
    int beats;
    int beat;
    bit error;
    int once_beat = -1;
    bit [1:0] once_resp;
    longint unsigned due;
    longint unsigned aw_cycle;
    longint unsigned line_no[$];
    bit [63:0] mask[$];
  endclass

  typedef struct {
    bit [AXI_DW-1:0] data;
    bit [AXI_SW-1:0] strb;
    bit last;
  } w_beat_t;

  qh_axi_txn aw_q[$];
  qh_axi_txn b_pend[$];
  qh_axi_txn r_pend[$];
  qh_axi_txn b_cur;
  qh_axi_txn r_cur;
  w_beat_t w_q[$];
  longint unsigned b_last_due[1<<AXI_IDW];
  longint unsigned r_last_due[1<<AXI_IDW];
  int reads;
  int writes;
  int w_bursts;
  int zero_strobe_beats;
  int rd_open[1<<AXI_IDW];
  int wr_open[1<<AXI_IDW];
  int max_rd_open;
  int max_wr_open;

  // Due cycle of every open read burst per ID, in AR order, and the burst now on the R channel
  longint unsigned r_due_of[1<<AXI_IDW][$];
  bit r_on_wire;
  int r_wire_id;
  bit host_armed;

  function automatic int open_ids(int open[1<<AXI_IDW]);
    int count;
    count = 0;
    foreach (open[i]) if (open[i] != 0) count++;
    return count;
  endfunction

  function automatic bit [AXI_DW-1:0] read_line(longint unsigned line_no);
    return model.nodes[NODE].mem.read_line(line_no);
  endfunction

  // Every burst closed and every response given
  function automatic bit quiet();
    return aw_q.size() == 0 && w_q.size() == 0 && b_pend.size() == 0 && r_pend.size() == 0 &&
        b_cur == null && r_cur == null && !bvalid && !rvalid && open_ids(rd_open) == 0 &&
        open_ids(wr_open) == 0;
  endfunction

  function automatic bit pct(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit in_error(longint unsigned addr, int beats);
    return knobs.err_hi[NODE] > knobs.err_lo[NODE] && addr < knobs.err_hi[NODE] &&
        addr + beats * 64 > knobs.err_lo[NODE];
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int len, int size,
                                      int burst);
    if (size != 6) sb.error($sformatf("node %0d: %s size %0d, expected 6", NODE, kind, size));
    if (burst != 1) sb.error($sformatf("node %0d: %s burst type %0d", NODE, kind, burst));
    if (len + 1 > AXI_MAX_BEATS)
      sb.error($sformatf("node %0d: %s burst of %0d beats", NODE, kind, len + 1));
    if ((addr >> 12) != (((addr & ~64'd63) + longint'(len) * 64) >> 12))
      sb.error($sformatf("node %0d: %s burst at %h of %0d beats crosses 4 KB", NODE, kind, addr,
                         len + 1));
  endfunction

  function automatic longint unsigned latency();
    return longint'($urandom_range(knobs.lat_max[NODE], knobs.lat_min[NODE]));
  endfunction

  function automatic longint unsigned write_latency();
    if (knobs.wr_lat_max[NODE] == 0) return latency();
    return longint'($urandom_range(knobs.wr_lat_max[NODE], knobs.wr_lat_min[NODE]));
  endfunction

  // Earliest due transaction whose ID has nothing older waiting
  function automatic int pick(ref qh_axi_txn q[$]);
    int best;
    best = -1;
    foreach (q[i]) begin
      if (q[i].due > cycle) continue;
      if (best < 0 || q[i].due < q[best].due) best = i;
    end
    return best;
  endfunction

  // Any due burst that is the oldest of its ID, for read data interleaved across IDs
  function automatic int pick_any(ref qh_axi_txn q[$]);
    int ready[$];
    longint unsigned first_due[int];
    foreach (q[i])
      if (!first_due.exists(q[i].id) || q[i].due < first_due[q[i].id]) first_due[q[i].id] = q[i].due;
    foreach (q[i]) if (q[i].due <= cycle && q[i].due == first_due[q[i].id]) ready.push_back(i);
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size() - 1, 0)];
  endfunction

  // Watch the channels as the design sees them at this edge, before the model moves on. A burst
  // is checked against the bursts still waiting when its first beat is shown, and a response
  // counts as held back once it has been due for a cycle with nothing on its channel.
  function automatic void watch_host(qh_mem_counts c);
    if (host_armed && ((awvalid && !awready) || (wvalid && !wready) || (arvalid && !arready)))
      c.ready_stalls++;

    // Read data order
    if (rvalid && !rready) c.r_held++;
    if (rvalid && !knobs.r_interleave[NODE]) begin
      if (!r_on_wire) begin
        longint unsigned due;
        due = r_due_of[rid].size() != 0 ? r_due_of[rid][0] : 0;
        foreach (r_pend[i])
          if (r_pend[i].due < due) begin
            c.rd_out_of_order++;
            break;
          end
        r_on_wire = 1;
        r_wire_id = int'(rid);
        c.rd_bursts++;
      end else if (int'(rid) != r_wire_id) c.rd_interleaved++;
    end
    if (rvalid && rready) begin
      if (c.rd_beats == 0) c.rd_first_beat = cycle;
      c.rd_last_beat = cycle;
      c.rd_beats++;
      if (rlast) begin
        if (r_due_of[rid].size() != 0) void'(r_due_of[rid].pop_front());
        r_on_wire = 0;
      end
    end

    // Responses held back
    if (!rvalid)
      foreach (r_pend[i])
        if (r_pend[i].due < cycle) begin
          c.rd_idle_due++;
          break;
        end
    if (!bvalid)
      foreach (b_pend[i])
        if (b_pend[i].due < cycle) begin
          c.wr_idle_due++;
          break;
        end
  endfunction

  initial begin
    make_globals();
    awready = 0;
    wready = 0;
    arready = 0;
    bvalid = 0;
    rvalid = 0;
    bid = '0;
    bresp = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
  end

  qh_mem_counts counts;

  always @(posedge clk) begin
    qh_node_state node_state;
    node_state = model.nodes[NODE];
    counts = mem_counts[NODE];

    // The interconnect is powered up with the shim, so nothing it held survives por_n. The
    // four draws of a normal idle cycle are still made, so that a seed keeps its stimulus.
    if (!por_n) begin
      void'(pct(knobs.b_bubble_pct[NODE]));
      void'(pct(knobs.aw_stall_pct[NODE]));
      void'(pct(knobs.w_stall_pct[NODE]));
      void'(pct(knobs.ar_stall_pct[NODE]));
      aw_q.delete();
      w_q.delete();
      b_pend.delete();
      r_pend.delete();
      b_cur = null;
      r_cur = null;
      bvalid <= 0;
      rvalid <= 0;
      awready <= 0;
      wready <= 0;
      arready <= 0;
      foreach (b_last_due[i]) b_last_due[i] = 0;
      foreach (r_last_due[i]) r_last_due[i] = 0;
      foreach (rd_open[i]) rd_open[i] = 0;
      foreach (wr_open[i]) wr_open[i] = 0;
      foreach (r_due_of[i]) r_due_of[i].delete();
      r_on_wire = 0;
      host_armed = 0;
    end else begin
      watch_host(counts);

      // Address channels
      if (awvalid && awready) begin
        qh_axi_txn t;
        t = new();
        t.id = int'(awid);
        t.addr = awaddr;
        t.beats = int'(awlen) + 1;
        t.error = in_error(awaddr, t.beats);
        t.aw_cycle = cycle;
        check_burst("write", awaddr, int'(awlen), int'(awsize), int'(awburst));
        if (UNIQUE_IDS && wr_open[t.id] != 0)
          sb.error($sformatf("node %0d: write ID %0d reused while open", NODE, t.id));
        wr_open[t.id]++;
        aw_q.push_back(t);
        writes++;
        counts.aw_count++;
        if (awaddr >= CTX_BASE && awaddr < RGN_BASE) counts.ctx_writes++;
        sb.on_aw(NODE, awaddr);
      end
      if (arvalid && arready) begin
        qh_axi_txn t;
        t = new();
        t.id = int'(arid);
        t.addr = araddr;
        t.beats = int'(arlen) + 1;
        check_burst("read", araddr, int'(arlen), int'(arsize), int'(arburst));
        if (knobs.rd_once_line[NODE] != 0 && knobs.rd_once_line[NODE] >= (araddr & ~64'd63) &&
            knobs.rd_once_line[NODE] < (araddr & ~64'd63) + longint'(t.beats) * 64) begin
          t.once_beat = int'((knobs.rd_once_line[NODE] - (araddr & ~64'd63)) >> 6);
          t.once_resp = knobs.rd_once_resp[NODE];
          knobs.rd_once_line[NODE] = 0;
        end
        if (UNIQUE_IDS && rd_open[t.id] != 0)
          sb.error($sformatf("node %0d: read ID %0d reused while open", NODE, t.id));
        rd_open[t.id]++;
        counts.ar_count++;
        if (araddr >= CTX_BASE && araddr < RGN_BASE) begin
          counts.ctx_reads++;
          sb.on_ctx_read(NODE, int'((araddr - CTX_BASE) / CTX_REC_BYTES));
        end
        if (araddr >= PGL_BASE && araddr < SQ_BASE) counts.pgl_reads++;
        if (araddr >= SQ_BASE && araddr < CQ_RING_BASE) begin
          int conn;
          int slot_end;
          conn = int'((araddr - SQ_BASE) >> 16);
          slot_end = int'(araddr[15:6]) + t.beats;
          if (!counts.sq_read_end.exists(conn) || counts.sq_read_end[conn] < slot_end)
            counts.sq_read_end[conn] = slot_end;
        end
        t.due = cycle + latency();
        if (t.due <= r_last_due[t.id]) t.due = r_last_due[t.id] + 1;
        r_last_due[t.id] = t.due;
        r_pend.push_back(t);
        r_due_of[t.id].push_back(t.due);
        reads++;
      end

      // Write data, in address order
      if (wvalid && wready) begin
        w_beat_t b;
        b.data = wdata;
        b.strb = wstrb;
        b.last = wlast;
        w_q.push_back(b);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        qh_axi_txn t;
        w_beat_t b;
        longint unsigned line_no;
        t = aw_q[0];
        b = w_q.pop_front();
        line_no = (t.addr >> 6) + t.beat;
        if (t.beat == 0 && b.strb != 0 && (b.strb & ~(64'hFFFF_FFFF_FFFF_FFFF << t.addr[5:0])) != 0)
          sb.error($sformatf("node %0d: strobes below the start address %h", NODE, t.addr));
        sb.check_barred(NODE, line_no, b.strb, t.aw_cycle);
        if (b.strb == 0) zero_strobe_beats++;
        if (!t.error) begin
          node_state.mem.write_line(line_no, b.data, b.strb);
          sb.on_write_beat(NODE, line_no, b.data, b.strb);
          t.line_no.push_back(line_no);
          t.mask.push_back(b.strb);
        end
        t.beat++;
        if (b.last != (t.beat == t.beats))
          sb.error($sformatf("node %0d: WLAST on beat %0d of a %0d-beat burst at %h", NODE, t.beat,
                             t.beats, t.addr));
        if (b.last || t.beat == t.beats) begin
          void'(aw_q.pop_front());
          w_bursts++;
          t.due = cycle + write_latency();
          if (t.due <= b_last_due[t.id]) t.due = b_last_due[t.id] + 1;
          b_last_due[t.id] = t.due;
          b_pend.push_back(t);
        end
      end

      // Write responses
      if (bvalid && bready) begin
        if (bresp != AXI_OKAY) counts.wr_error_resps++;
        foreach (b_cur.line_no[i]) sb.on_write_landed(NODE, b_cur.line_no[i], b_cur.mask[i]);
        wr_open[b_cur.id]--;
        b_cur = null;
      end
      if (b_cur == null && !pct(knobs.b_bubble_pct[NODE])) begin
        int i;
        i = pick(b_pend);
        if (i >= 0) begin
          b_cur = b_pend[i];
          b_pend.delete(i);
        end
      end
      bvalid <= b_cur != null;
      if (b_cur != null) begin
        bid <= AXI_IDW'(b_cur.id);
        bresp <= b_cur.error ? AXI_SLVERR : AXI_OKAY;
      end

      // Read data, one burst at a time
      if (rvalid && rready) begin
        if (rresp != AXI_OKAY) counts.rd_error_beats++;
        r_cur.beat++;
        if (r_cur.beat == r_cur.beats) begin
          rd_open[r_cur.id]--;
          r_cur = null;
        end else if (knobs.r_interleave[NODE]) begin
          r_pend.push_back(r_cur);
          r_cur = null;
        end
      end
      if (r_cur == null) begin
        int i;
        i = knobs.r_interleave[NODE] ? pick_any(r_pend) : pick(r_pend);
        if (i >= 0) begin
          r_cur = r_pend[i];
          r_pend.delete(i);
        end
      end
      if (r_cur != null && !(rvalid && !rready) && pct(knobs.r_bubble_pct[NODE])) rvalid <= 0;
      else if (r_cur != null) begin
        rvalid <= 1;
        rid <= AXI_IDW'(r_cur.id);
        rdata <= node_state.mem.read_line((r_cur.addr >> 6) + r_cur.beat);
        if (r_cur.beat == r_cur.once_beat) rresp <= r_cur.once_resp;
        else rresp <= in_error(((r_cur.addr >> 6) + r_cur.beat) << 6, 1) ? AXI_SLVERR : AXI_OKAY;
        rlast <= r_cur.beat + 1 == r_cur.beats;
      end else rvalid <= 0;

      if (open_ids(rd_open) > max_rd_open) max_rd_open = open_ids(rd_open);
      if (open_ids(wr_open) > max_wr_open) max_wr_open = open_ids(wr_open);

      // Ready stalls
      awready <= !pct(knobs.aw_stall_pct[NODE]);
      wready <= !pct(knobs.w_stall_pct[NODE]);
      arready <= !pct(knobs.ar_stall_pct[NODE]);
      host_armed = 1;
    end
  end

  // First cycle of every read address, before the handshake
  logic ar_waiting;

  initial ar_waiting = 0;

  always @(posedge clk) begin
    if (mem_counts[NODE] != null && mem_counts[NODE].keep_ar && arvalid && !ar_waiting) begin
      mem_counts[NODE].ar_at.push_back(cycle);
      mem_counts[NODE].ar_addr.push_back(araddr);
    end
    ar_waiting <= arvalid && !arready;
  end

endmodule
