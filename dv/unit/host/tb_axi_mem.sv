// Host memory model for the AXI4 master: random ready, latency and order across IDs.
// Lines with address bit 47 set answer SLVERR. Checks burst shape and W beat counts.
module tb_axi_mem
  import qh_pkg::*;
(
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

  typedef struct {
    logic [AXI_IDW-1:0]  id;
    logic [AXI_AW-1:0]   addr;
    logic [AXI_LENW-1:0] len;
    longint unsigned     due;
    logic [1:0]          resp;
  } burst_t;

  typedef struct {
    logic [AXI_DW-1:0] data;
    logic [AXI_SW-1:0] strb;
    logic              last;
  } beat_t;

  // Knobs, set by the testbench
  int unsigned ready_pct = 80;
  int unsigned lat_min = 20;
  int unsigned lat_max = 120;

  // Results
  int unsigned errors = 0;
  int unsigned aw_count = 0;
  int unsigned w_bursts = 0;
  int unsigned zero_strobe_beats = 0;
  int unsigned rd_error_beats = 0;
  int unsigned wr_error_resps = 0;
  int unsigned max_rd_open = 0;
  int unsigned max_wr_open = 0;

  logic [AXI_DW-1:0] mem[logic [AXI_AW-7:0]];
  burst_t aw_q[$];
  beat_t w_q[$];
  burst_t b_list[$];
  burst_t r_list[$];
  burst_t r_cur;
  bit r_busy;
  int unsigned r_beat;
  int unsigned w_beat;
  bit rd_open[AXI_MAX_RD];
  bit wr_open[AXI_MAX_WR];
  longint unsigned now;

  function automatic logic [AXI_DW-1:0] pattern(input logic [AXI_AW-7:0] line);
    return {8{line, 6'd0}};
  endfunction

  function automatic logic [AXI_DW-1:0] read_line(input logic [AXI_AW-7:0] line);
    if (mem.exists(line)) return mem[line];
    return pattern(line);
  endfunction

  function automatic int unsigned open_count(input bit open[]);
    int unsigned n = 0;
    foreach (open[i]) n += open[i];
    return n;
  endfunction

  function automatic bit shape_ok(input logic [AXI_AW-1:0] addr, input logic [AXI_LENW-1:0] len,
                                  input logic [2:0] size, input logic [1:0] burst);
    return size == 3'd6 && burst == 2'b01 && len < 16 && (int'(addr[11:6]) + int'(len)) < 64;
  endfunction

  // One write beat of the oldest burst
  task automatic apply_beat();
    burst_t b;
    beat_t w;
    logic [AXI_AW-7:0] line;
    logic [AXI_DW-1:0] cur;
    b = aw_q[0];
    w = w_q.pop_front();
    line = b.addr[AXI_AW-1:6] + (AXI_AW - 6)'(w_beat);
    cur = read_line(line);
    for (int i = 0; i < AXI_SW; i++) if (w.strb[i]) cur[i*8+:8] = w.data[i*8+:8];
    if (w.strb != '0) mem[line] = cur;
    else zero_strobe_beats++;
    if (w.last != (w_beat == int'(b.len))) begin
      $display("ERROR: mem: wlast %0d on beat %0d of a %0d-beat burst id %0d", w.last, w_beat,
               b.len + 1, b.id);
      errors++;
    end
    if (w_beat == int'(b.len)) begin
      b.due  = now + lat_min + ($urandom % (lat_max - lat_min + 1));
      b.resp = b.addr[47] ? 2'b10 : 2'b00;
      b_list.push_back(b);
      void'(aw_q.pop_front());
      w_beat = 0;
      w_bursts++;
    end else begin
      w_beat++;
    end
  endtask

  always @(posedge clk) begin
    if (!por_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      aw_q.delete();
      w_q.delete();
      b_list.delete();
      r_list.delete();
      r_busy = 0;
      w_beat = 0;
      now = 0;
      foreach (rd_open[i]) rd_open[i] = 0;
      foreach (wr_open[i]) wr_open[i] = 0;
    end else begin
      now++;

      // Address and data handshakes of this cycle
      if (awvalid && awready) begin
        burst_t b;
        b.id   = awid;
        b.addr = awaddr;
        b.len  = awlen;
        b.due  = 0;
        b.resp = 2'b00;
        if (!shape_ok(awaddr, awlen, awsize, awburst)) begin
          $display("ERROR: mem: bad write burst addr %h len %0d", awaddr, awlen);
          errors++;
        end
        if (wr_open[awid]) begin
          $display("ERROR: mem: write id %0d reused while open", awid);
          errors++;
        end
        wr_open[awid] = 1;
        aw_q.push_back(b);
        aw_count++;
      end
      if (wvalid && wready) begin
        beat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        w_q.push_back(w);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) apply_beat();

      if (arvalid && arready) begin
        burst_t b;
        b.id   = arid;
        b.addr = araddr;
        b.len  = arlen;
        b.due  = now + lat_min + ($urandom % (lat_max - lat_min + 1));
        b.resp = araddr[47] ? 2'b10 : 2'b00;
        if (!shape_ok(araddr, arlen, arsize, arburst)) begin
          $display("ERROR: mem: bad read burst addr %h len %0d", araddr, arlen);
          errors++;
        end
        if (rd_open[arid]) begin
          $display("ERROR: mem: read id %0d reused while open", arid);
          errors++;
        end
        rd_open[arid] = 1;
        r_list.push_back(b);
      end
      if (open_count(rd_open) > max_rd_open) max_rd_open = open_count(rd_open);
      if (open_count(wr_open) > max_wr_open) max_wr_open = open_count(wr_open);

      // Write responses, any due one
      if (bvalid && bready) begin
        wr_open[bid] = 0;
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int pick;
        pick = -1;
        foreach (b_list[i]) if (pick < 0 && b_list[i].due <= now && ($urandom % 2 == 0)) pick = i;
        if (pick >= 0) begin
          bid <= b_list[pick].id;
          bresp <= b_list[pick].resp;
          bvalid <= 1'b1;
          if (b_list[pick].resp != 2'b00) wr_error_resps++;
          b_list.delete(pick);
        end
      end

      // Read data, bursts in any order once due, beats of one burst together
      if (rvalid && rready) begin
        if (rlast) begin
          rd_open[rid] = 0;
          r_busy = 0;
        end
        rvalid <= 1'b0;
      end
      if (!r_busy) begin
        int pick;
        pick = -1;
        foreach (r_list[i]) if (pick < 0 && r_list[i].due <= now && ($urandom % 2 == 0)) pick = i;
        if (pick >= 0) begin
          r_cur = r_list[pick];
          r_list.delete(pick);
          r_busy = 1;
          r_beat = 0;
        end
      end
      if (r_busy && (!rvalid || rready) && !(rvalid && rready && rlast)) begin
        if ($urandom % 100 < ready_pct) begin
          rid <= r_cur.id;
          rdata <= read_line(r_cur.addr[AXI_AW-1:6] + (AXI_AW - 6)'(r_beat));
          rresp <= r_cur.resp;
          rlast <= (r_beat == int'(r_cur.len));
          rvalid <= 1'b1;
          if (r_cur.resp != 2'b00) rd_error_beats++;
          r_beat++;
        end
      end

      awready <= ($urandom % 100) < ready_pct;
      wready  <= ($urandom % 100) < ready_pct;
      arready <= ($urandom % 100) < ready_pct;
    end
  end

  // Every burst closed and every response given
  function automatic bit quiet();
    return aw_q.size() == 0 && w_q.size() == 0 && w_beat == 0 && b_list.size() == 0 &&
        r_list.size() == 0 && !r_busy && !bvalid && !rvalid && open_count(rd_open) == 0 &&
        open_count(wr_open) == 0;
  endfunction

endmodule
