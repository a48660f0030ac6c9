// Unit test of qh_host with qh_cq as its completion writer and interrupt source
module tb_qh_host;
  import qh_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;

  always #1 clk = ~clk;

  // AXI4-Lite
  logic [AXIL_AW-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b1;
  logic [AXIL_AW-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b1;

  // AXI4 master
  logic [AXI_IDW-1:0] m_awid;
  logic [AXI_AW-1:0] m_awaddr;
  logic [AXI_LENW-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid;
  logic m_awready;
  logic [AXI_DW-1:0] m_wdata;
  logic [AXI_SW-1:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [AXI_IDW-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;
  logic [AXI_IDW-1:0] m_arid;
  logic [AXI_AW-1:0] m_araddr;
  logic [AXI_LENW-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid;
  logic m_arready;
  logic [AXI_IDW-1:0] m_rid;
  logic [AXI_DW-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_rvalid;
  logic m_rready;

  qh_cfg_t cfg;
  logic tpt_flush;
  logic [N_LINKS-1:0] link_up = 4'b1010;
  qh_events_t ev_cq;
  qh_events_t ev_tb[N_EV_UNITS];
  qh_events_t [N_EV_UNITS-1:0] ev_units;
  qh_link_events_t [N_EV_LINK_UNITS-1:0] ev_links;

  // Units other than qh_cq are driven by the tests
  initial begin
    foreach (ev_tb[u]) ev_tb[u] = '0;
    ev_links = '0;
  end

  always_comb begin
    for (int u = 0; u < N_EV_UNITS; u++) ev_units[u] = ev_tb[u];
    ev_units[EVS_CQ] = ev_cq;
  end

  qh_axi_rd_if rd_ctx ();
  qh_axi_rd_if rd_sq ();
  qh_axi_rd_if rd_tx ();
  qh_axi_rd_if rd_tpt ();
  qh_axi_rd_if rd_cq ();
  qh_axi_rd_if rd_resp ();
  qh_work_if work ();
  qh_axi_wr_if wr_ctx ();
  qh_axi_wr_if wr_place ();
  qh_axi_wr_if wr_cq ();
  qh_axi_wr_if wr_resp ();
  qh_irq_if irq ();
  qh_db_if db ();
  qh_inline_if inl ();
  qh_regbus_if regs_ctx ();
  qh_regbus_if regs_place ();
  qh_regbus_if regs_cq ();
  qh_cqe_if cqe_rel ();
  qh_cqe_if cqe_reseq ();

  int unsigned errors = 0;

  qh_host u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .por_n         (por_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .m_axi_awid    (m_awid),
      .m_axi_awaddr  (m_awaddr),
      .m_axi_awlen   (m_awlen),
      .m_axi_awsize  (m_awsize),
      .m_axi_awburst (m_awburst),
      .m_axi_awvalid (m_awvalid),
      .m_axi_awready (m_awready),
      .m_axi_wdata   (m_wdata),
      .m_axi_wstrb   (m_wstrb),
      .m_axi_wlast   (m_wlast),
      .m_axi_wvalid  (m_wvalid),
      .m_axi_wready  (m_wready),
      .m_axi_bid     (m_bid),
      .m_axi_bresp   (m_bresp),
      .m_axi_bvalid  (m_bvalid),
      .m_axi_bready  (m_bready),
      .m_axi_arid    (m_arid),
      .m_axi_araddr  (m_araddr),
      .m_axi_arlen   (m_arlen),
      .m_axi_arsize  (m_arsize),
      .m_axi_arburst (m_arburst),
      .m_axi_arvalid (m_arvalid),
      .m_axi_arready (m_arready),
      .m_axi_rid     (m_rid),
      .m_axi_rdata   (m_rdata),
      .m_axi_rresp   (m_rresp),
      .m_axi_rlast   (m_rlast),
      .m_axi_rvalid  (m_rvalid),
      .m_axi_rready  (m_rready),
      .cfg           (cfg),
      .tpt_flush     (tpt_flush),
      .link_up       (link_up),
      .ev            (ev_units),
      .ev_link       (ev_links),
      .db            (db),
      .inl           (inl),
      .rd_ctx        (rd_ctx),
      .rd_sq         (rd_sq),
      .rd_tx         (rd_tx),
      .rd_tpt        (rd_tpt),
      .rd_cq         (rd_cq),
      .rd_resp       (rd_resp),
      .wr_ctx        (wr_ctx),
      .wr_place      (wr_place),
      .wr_cq         (wr_cq),
      .wr_resp       (wr_resp),
      .irq           (irq),
      .regs_ctx      (regs_ctx),
      .regs_place    (regs_place),
      .regs_cq       (regs_cq)
  );

  qh_cq u_cq (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cqe_rel  (cqe_rel),
      .cqe_reseq(cqe_reseq),
      .work     (work),
      .rd       (rd_cq),
      .wr       (wr_cq),
      .irq      (irq),
      .regs     (regs_cq),
      .ev       (ev_cq)
  );

  // Node 0 of the reference model is the host memory, open to every write. Address bit 47
  // answers SLVERR.
  initial begin
    qh_model_pkg::qh_node_state node;
    qh_tb_pkg::make_globals();
    node = new(0);
    node.mem.patterned = 1;
    qh_tb_pkg::model.nodes[0] = node;
    qh_tb_pkg::sb.allow(0, 0, 64'hFFFF_FFFF_FFFF_FFFF);
    qh_tb_pkg::knobs.lat_min[0] = 20;
    qh_tb_pkg::knobs.lat_max[0] = 120;
    qh_tb_pkg::knobs.aw_stall_pct[0] = 20;
    qh_tb_pkg::knobs.w_stall_pct[0] = 20;
    qh_tb_pkg::knobs.ar_stall_pct[0] = 20;
    qh_tb_pkg::knobs.r_bubble_pct[0] = 20;
    qh_tb_pkg::knobs.b_bubble_pct[0] = 20;
    qh_tb_pkg::knobs.err_lo[0] = 64'h8000_0000_0000;
    qh_tb_pkg::knobs.err_hi[0] = 64'h1_0000_0000_0000;
  end

  always @(posedge clk) qh_model_pkg::cycle <= qh_model_pkg::cycle + 1;

  qh_tb_axi_mem #(
      .NODE(0),
      .UNIQUE_IDS(1)
  ) u_mem (
      .clk    (clk),
      .por_n  (por_n),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (m_awsize),
      .awburst(m_awburst),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (m_arsize),
      .arburst(m_arburst),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (m_rready)
  );

  tb_rd_client #(
      .INDEX(0)
  ) u_rd_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd_ctx)
  );
  tb_rd_client #(
      .INDEX(1)
  ) u_rd_sq (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd_sq)
  );
  tb_rd_client #(
      .INDEX(2)
  ) u_rd_tx (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd_tx)
  );
  tb_rd_client #(
      .INDEX(3)
  ) u_rd_tpt (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd_tpt)
  );
  tb_rd_client #(
      .INDEX(4)
  ) u_rd_resp (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd_resp)
  );
  tb_wr_client #(
      .INDEX(0)
  ) u_wr_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .wr(wr_ctx)
  );
  tb_wr_client #(
      .INDEX(1)
  ) u_wr_place (
      .clk(clk),
      .rst_n(rst_n),
      .wr(wr_place)
  );
  tb_wr_client #(
      .INDEX(2)
  ) u_wr_resp (
      .clk(clk),
      .rst_n(rst_n),
      .wr(wr_resp)
  );

  // ---------------------------------------------------------------------------
  // Unit register models for ctx and place
  // ---------------------------------------------------------------------------

  logic [AXIL_AW-1:0] ctx_wr_addr[$];
  logic [31:0] ctx_wr_data[$];
  logic [AXIL_AW-1:0] place_wr_addr[$];
  logic [31:0] place_wr_data[$];

  always @(posedge clk) begin
    regs_ctx.rdata   <= regs_ctx.rd_valid ? {16'hC7C7, regs_ctx.addr} : 32'hX;
    regs_place.rdata <= regs_place.rd_valid ? {16'hA9A9, regs_place.addr} : 32'hX;
    if (regs_ctx.wr_valid) begin
      ctx_wr_addr.push_back(regs_ctx.addr);
      ctx_wr_data.push_back(regs_ctx.wdata);
    end
    if (regs_place.wr_valid) begin
      place_wr_addr.push_back(regs_place.addr);
      place_wr_data.push_back(regs_place.wdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Doorbell sink and inline reader
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [CONN_W-1:0]    conn;
    logic [WQE_IDX_W-1:0] pi;
    logic                 is_inline;
    logic [INLINE_W-1:0]  window;
    logic [6:0]           len;
  } doorbell_t;

  doorbell_t db_seen[$];
  bit db_enable = 1'b1;
  int unsigned tpt_flushes = 0;

  initial db.ready = 1'b0;
  initial begin
    inl.rd_valid = 1'b0;
    inl.rd_window = '0;
    inl.release_valid = 1'b0;
    inl.release_window = '0;
    inl.drop_valid = 1'b0;
    inl.drop_window = '0;
  end

  always @(negedge clk) db.ready <= db_enable && ($urandom % 4 != 0);

  always @(posedge clk) begin
    if (rst_n && db.valid && db.ready) begin
      doorbell_t d;
      d.conn = db.conn;
      d.pi = db.pi;
      d.is_inline = db.is_inline;
      d.window = db.window;
      d.len = db.inline_len;
      db_seen.push_back(d);
    end
    if (rst_n && tpt_flush) tpt_flushes++;
  end

  task automatic inline_read(input int unsigned window, output logic [511:0] data);
    @(negedge clk);
    inl.rd_valid  = 1'b1;
    inl.rd_window = INLINE_W'(window);
    @(negedge clk);
    inl.rd_valid = 1'b0;
    data = inl.rd_data;
  endtask

  task automatic inline_release(input int unsigned window);
    @(negedge clk);
    inl.release_valid  = 1'b1;
    inl.release_window = INLINE_W'(window);
    @(negedge clk);
    inl.release_valid = 1'b0;
  endtask

  task automatic inline_drop(input int unsigned window);
    @(negedge clk);
    inl.drop_valid  = 1'b1;
    inl.drop_window = INLINE_W'(window);
    @(negedge clk);
    inl.drop_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Completion producers
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [CQ_W-1:0] cq;
    qh_cqe_t         cqe;
  } taken_t;

  taken_t cqe_taken[$];
  taken_t rel_waiting[$];

  // Cache entry 0 holds a send queue of one WQE at address 0, which these tests never write, so
  // every send-queue entry reads wr_id and length zero from the memory pattern of line 0. The imm
  // of such an entry is zero as well, because only the fields of a send-queue completion are
  // carried. Each entry from qh_rel is preceded by a work item naming its connection.
  initial begin
    work.valid = 1'b0;
    work.ready = 1'b1;
    work.item = '0;
    work.item.conn = '1;
    @(posedge rst_n);
    @(negedge clk);
    work.valid = 1'b1;
    @(negedge clk);
    work.valid = 1'b0;
  end

  initial begin
    cqe_rel.valid = 1'b0;
    cqe_reseq.valid = 1'b0;
    cqe_rel.cq = '0;
    cqe_reseq.cq = '0;
    cqe_rel.cqe = '0;
    cqe_reseq.cqe = '0;
    cqe_rel.ctx_idx = '0;
    cqe_reseq.ctx_idx = '0;
    cqe_rel.queued = 1'b0;
    cqe_reseq.queued = 1'b0;
    cqe_rel.queued_idx = '0;
    cqe_reseq.queued_idx = '0;
  end

  always @(posedge clk) begin
    if (rst_n && cqe_rel.valid && cqe_rel.ready) begin
      taken_t t;
      t = '{cqe_rel.cq, cqe_rel.cqe};
      t.cqe.wr_id = '0;
      t.cqe.length = '0;
      t.cqe.imm = '0;
      rel_waiting.push_back(t);
    end
    // Send-queue entries reach the round robin in the order qh_rel gave them
    if (rst_n && u_cq.cqe_send.valid && u_cq.cqe_send.ready) begin
      if (rel_waiting.size() == 0) begin
        $display("ERROR: send-queue entry with none given");
        errors++;
      end else begin
        cqe_taken.push_back(rel_waiting.pop_front());
      end
    end
    if (rst_n && cqe_reseq.valid && cqe_reseq.ready) begin
      cqe_taken.push_back('{cqe_reseq.cq, cqe_reseq.cqe});
    end
  end

  function automatic qh_cqe_t random_cqe();
    qh_cqe_t c;
    c.wr_id = {$urandom, $urandom};
    c.conn = CONN_W'($urandom % 65535);
    c.opcode = 8'($urandom);
    c.status = 8'($urandom % 7);
    c.length = $urandom;
    c.imm = $urandom;
    c.wqe_index = WQE_IDX_W'($urandom);
    c.ring = '0;
    c.src_node = '0;
    c.src_conn = '0;
    c.reserved1 = '0;
    c.reserved2 = '0;
    c.reserved3 = '0;
    c.phase = 1'($urandom);
    return c;
  endfunction

  // A work item of the entry's connection passes first, as in the design, and qh_rel marks the
  // push into its completion queue before it offers the entry. Returns once qh_cq_wqe has passed
  // the entry on.
  task automatic push_rel(input logic [CQ_W-1:0] cq, input qh_cqe_t cqe);
    @(negedge clk);
    work.item.conn = cqe.conn;
    work.valid = 1'b1;
    @(negedge clk);
    work.valid = 1'b0;
    cqe_rel.queued = 1'b1;
    @(negedge clk);
    cqe_rel.queued = 1'b0;
    cqe_rel.valid = 1'b1;
    cqe_rel.cq = cq;
    cqe_rel.cqe = cqe;
    forever begin
      #0.5;
      if (cqe_rel.ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    cqe_rel.valid = 1'b0;
    // The entry reaches the round robin only once its WQE read is back
    while (rel_waiting.size() != 0) @(negedge clk);
  endtask

  task automatic push_reseq(input logic [CQ_W-1:0] cq, input qh_cqe_t cqe);
    @(negedge clk);
    cqe_reseq.valid = 1'b1;
    cqe_reseq.cq = cq;
    cqe_reseq.cqe = cqe;
    forever begin
      #0.5;
      if (cqe_reseq.ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    cqe_reseq.valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------

  task automatic lite_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int unsigned order = $urandom % 3;
    int unsigned delay = $urandom % 3;
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_hs;
    bit w_hs;
    @(negedge clk);
    forever begin
      awvalid = !aw_done && (order != 2 || delay == 0);
      wvalid  = !w_done && (order != 1 || delay == 0);
      awaddr  = addr;
      wdata   = data;
      wstrb   = strb;
      if (aw_done && w_done) break;
      if (delay != 0) delay--;
      #0.5;
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      @(negedge clk);
      if (aw_hs) aw_done = 1;
      if (w_hs) w_done = 1;
    end
    forever begin
      #0.5;
      if (bvalid && bready) break;
      @(negedge clk);
    end
    resp = bresp;
    @(negedge clk);
  endtask

  task automatic lite_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    forever begin
      #0.5;
      if (arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      #0.5;
      if (rvalid && rready) break;
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
  endtask

  task automatic write_reg(input logic [AXIL_AW-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(addr, data, 4'hF, resp);
    if (resp != 2'b00) begin
      $display("ERROR: write %h: resp %0d", addr, resp);
      errors++;
    end
  endtask

  task automatic expect_reg(input logic [AXIL_AW-1:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    lite_read(addr, data, resp);
    if (resp != 2'b00 || data !== expected) begin
      $display("ERROR: read %h: got %h resp %0d, expected %h", addr, data, resp, expected);
      errors++;
    end
  endtask

  task automatic expect_decerr(input logic [AXIL_AW-1:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    lite_read(addr, data, resp);
    if (resp != 2'b11) begin
      $display("ERROR: read %h: resp %0d, expected DECERR", addr, resp);
      errors++;
    end
    lite_write(addr, 32'h5A5A_5A5A, 4'hF, resp);
    if (resp != 2'b11) begin
      $display("ERROR: write %h: resp %0d, expected DECERR", addr, resp);
      errors++;
    end
  endtask

  function automatic logic [AXIL_AW-1:0] stat_addr(input int unsigned event_index);
    return REG_STAT_BASE + AXIL_AW'(4 * event_index);
  endfunction

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $display("ERROR: check failed: %s", what);
      errors++;
    end
  endtask

  // Random ready on the slave response channels
  bit lite_random_ready = 1'b0;
  bit lite_hold_ready = 1'b0;
  always @(negedge clk) begin
    bready <= !lite_hold_ready && (!lite_random_ready || ($urandom % 3 != 0));
    rready <= !lite_hold_ready && (!lite_random_ready || ($urandom % 3 != 0));
  end

  // Responses taken, and responses dropped without their handshake
  int unsigned b_taken = 0;
  int unsigned r_taken = 0;
  int unsigned lite_lost = 0;
  logic bvalid_q = 1'b0;
  logic rvalid_q = 1'b0;
  logic bready_q = 1'b0;
  logic rready_q = 1'b0;
  always @(posedge clk) begin
    if (bvalid && bready) b_taken++;
    if (rvalid && rready) r_taken++;
    if ((bvalid_q && !bready_q && !bvalid) || (rvalid_q && !rready_q && !rvalid)) lite_lost++;
    bvalid_q <= bvalid;
    rvalid_q <= rvalid;
    bready_q <= bready;
    rready_q <= rready;
  end

  // ---------------------------------------------------------------------------
  // Memory helpers
  // ---------------------------------------------------------------------------

  function automatic logic [255:0] mem_entry(input logic [AXI_AW-1:0] addr);
    logic [AXI_DW-1:0] line;
    line = u_mem.read_line(addr[AXI_AW-1:6]);
    return addr[5] ? line[511:256] : line[255:0];
  endfunction

  function automatic logic [31:0] mem_word(input logic [AXI_AW-1:0] addr);
    logic [AXI_DW-1:0] line;
    line = u_mem.read_line(addr[AXI_AW-1:6]);
    return line[addr[5:2]*32+:32];
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_traffic(input bit on);
    u_rd_ctx.enable = on;
    u_rd_sq.enable = on;
    u_rd_tx.enable = on;
    u_rd_tpt.enable = on;
    u_wr_ctx.enable = on;
    u_wr_place.enable = on;
    u_rd_resp.enable = on;
    u_wr_resp.enable = on;
  endtask

  function automatic int unsigned clients_pending();
    return u_rd_ctx.pending() + u_rd_sq.pending() + u_rd_tx.pending() + u_rd_tpt.pending() +
        u_wr_ctx.pending() + u_wr_place.pending() + u_rd_resp.pending() + u_wr_resp.pending();
  endfunction

  task automatic wait_quiet();
    int unsigned guard = 0;
    while ((clients_pending() != 0 || !u_mem.quiet()) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 20000, "traffic drained");
  endtask

  // ---------------------------------------------------------------------------
  // Write log of the AXI master: when each AW and first W beat were first presented and when
  // the B response came back, in cycles
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [AXI_AW-1:0] addr;
    logic [AXI_IDW-1:0] id;
    longint aw_start;
    longint w_start;
    longint b_cycle;
    logic [AXI_DW-1:0] data;
    logic [AXI_SW-1:0] strb;
  } write_t;

  longint cycle = 0;
  write_t writes[$];
  int unsigned write_of_id[AXI_MAX_WR];
  longint aw_first = -1;
  longint w_first = -1;
  bit w_mid_burst = 0;
  int unsigned w_bursts_seen = 0;
  longint w_starts[$];
  logic [AXI_DW-1:0] w_datas[$];
  logic [AXI_SW-1:0] w_strbs[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // The master valids are unknown until the first edge with por_n low
  always @(posedge clk) begin
    if (por_n) log_write_channels();
  end

  task automatic log_write_channels();
    if (m_awvalid && aw_first < 0) aw_first = cycle;
    if (m_awvalid && m_awready) begin
      write_t w;
      w.addr = m_awaddr;
      w.id = m_awid;
      w.aw_start = aw_first;
      w.w_start = -1;
      w.b_cycle = -1;
      w.data = '0;
      w.strb = '0;
      write_of_id[m_awid] = writes.size();
      writes.push_back(w);
      aw_first = -1;
    end
    if (m_wvalid && !w_mid_burst && w_first < 0) w_first = cycle;
    if (m_wvalid && m_wready) begin
      if (!w_mid_burst) begin
        w_starts.push_back(w_first);
        w_datas.push_back(m_wdata);
        w_strbs.push_back(m_wstrb);
        w_first = -1;
      end
      w_mid_burst = !m_wlast;
    end
    while (w_bursts_seen < writes.size() && w_starts.size() != 0) begin
      writes[w_bursts_seen].w_start = w_starts.pop_front();
      writes[w_bursts_seen].data = w_datas.pop_front();
      writes[w_bursts_seen].strb = w_strbs.pop_front();
      w_bursts_seen++;
    end
    if (m_bvalid && m_bready) writes[write_of_id[m_bid]].b_cycle = cycle;
  endtask

  // Cycles in which qh_cq held a retire for a full notification queue, and in which the NQ
  // in-flight table was full
  int unsigned retire_held = 0;
  int unsigned nq_flight_full = 0;

  always @(posedge clk) begin
    if (rst_n && u_cq.retire_valid && !u_cq.notify_ready) retire_held++;
    if (rst_n && !u_cq.u_nq.flight_room) nq_flight_full++;
  end

  // The first cycle in which any part of a write was presented
  function automatic longint write_first(input write_t w);
    return (w.w_start >= 0 && w.w_start < w.aw_start) ? w.w_start : w.aw_start;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "tb_qh_host_tests.svh"

endmodule
