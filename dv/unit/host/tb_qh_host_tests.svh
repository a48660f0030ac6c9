  // Completed writes of every write client must be in memory
  task automatic check_written();
    int unsigned lines = 0;
    foreach (u_wr_ctx.done[i]) begin
      for (int b = 0; b <= int'(u_wr_ctx.done[i].len); b++) begin
        logic [AXI_AW-7:0] line = u_wr_ctx.done[i].addr[AXI_AW-1:6] + (AXI_AW - 6)'(b);
        check(u_mem.read_line(line) == u_wr_ctx.payload(line), "ctx write data in memory");
        lines++;
      end
    end
    foreach (u_wr_place.done[i]) begin
      for (int b = 0; b <= int'(u_wr_place.done[i].len); b++) begin
        logic [AXI_AW-7:0] line = u_wr_place.done[i].addr[AXI_AW-1:6] + (AXI_AW - 6)'(b);
        check(u_mem.read_line(line) == u_wr_place.payload(line), "place write data in memory");
        lines++;
      end
    end
    foreach (u_wr_resp.done[i]) begin
      for (int b = 0; b <= int'(u_wr_resp.done[i].len); b++) begin
        logic [AXI_AW-7:0] line = u_wr_resp.done[i].addr[AXI_AW-1:6] + (AXI_AW - 6)'(b);
        check(u_mem.read_line(line) == u_wr_resp.payload(line), "resp write data in memory");
        lines++;
      end
    end
    $display("  %0d written lines checked", lines);
  endtask

  task automatic client_errors();
    check(u_rd_ctx.errors + u_rd_sq.errors + u_rd_tx.errors + u_rd_tpt.errors +
          u_rd_resp.errors == 0, "read clients saw no bad response");
    check(u_wr_ctx.errors + u_wr_place.errors + u_wr_resp.errors == 0,
          "write clients saw no bad response");
    check(qh_tb_pkg::sb.errors == 0, "memory model saw legal bursts");
  endtask

  task automatic test_reset_values();
    $display("reset values");
    expect_reg(REG_VERSION, 32'h5148_0100);
    expect_reg(REG_CTRL, 32'h0);
    expect_reg(REG_NODE_ID, 32'h0);
    expect_reg(REG_LINK_MODE, 32'hF0);
    expect_reg(REG_MAX_PAYLOAD, 32'd12);
    expect_reg(REG_STATUS, 32'hA);
    expect_reg(REG_CTX_BASE_LO, 32'h0);
    expect_reg(REG_CTX_BASE_HI, 32'h0);
    expect_reg(REG_RGN_BASE_LO, 32'h0);
    expect_reg(REG_RGN_BASE_HI, 32'h0);
    expect_reg(REG_ACK_COUNT, 32'd8);
    expect_reg(REG_ACK_TIMER, 32'd256);
    expect_reg(REG_RETRY_TIMEOUT, 32'd4096);
    expect_reg(REG_RETRY_LIMIT, 32'd7);
    expect_reg(REG_WINDOW, 32'd256);
    expect_reg(REG_BACKOFF, 32'd1024);
    expect_reg(REG_INT_STATUS, 32'h0);
    expect_reg(REG_INT_ENABLE, 32'h0);
    expect_reg(REG_INT_ADDR_LO, 32'h0);
    expect_reg(REG_INT_ADDR_HI, 32'h0);
    expect_reg(REG_INT_DATA, 32'h0);
    expect_reg(REG_TPT_FLUSH, 32'h0);
    expect_reg(REG_DOORBELL, 32'h0);
    expect_reg(REG_DB_STATUS, 32'h0);
    for (int unsigned i = 0; i < N_EVENTS; i++) expect_reg(stat_addr(i), 32'h0);
    check(cfg.enable == 1'b0 && cfg.max_payload_log2 == 4'd12 && cfg.window == 9'd256 &&
          cfg.path_enable == 4'hF && cfg.path_width_log2 == 2'd0 && cfg.ack_count == 8'd8 &&
          cfg.ack_timer == 16'd256 && cfg.retry_timeout == 24'd4096 &&
          cfg.retry_limit == 4'd7 && cfg.backoff == 16'd1024, "cfg reset values");
  endtask

  task automatic test_registers();
    $display("register access");
    write_reg(REG_NODE_ID, 32'hFFFF_F123);
    expect_reg(REG_NODE_ID, 32'h123);
    write_reg(REG_LINK_MODE, 32'hFFFF_FFFF);
    expect_reg(REG_LINK_MODE, 32'hF3);
    write_reg(REG_LINK_MODE, 32'h0000_0051);
    expect_reg(REG_LINK_MODE, 32'h51);
    check(cfg.path_enable == 4'h5 && cfg.path_width_log2 == 2'd1, "cfg link mode");
    write_reg(REG_MAX_PAYLOAD, 32'd3);
    expect_reg(REG_MAX_PAYLOAD, 32'd8);
    write_reg(REG_MAX_PAYLOAD, 32'd20);
    expect_reg(REG_MAX_PAYLOAD, 32'd12);
    write_reg(REG_MAX_PAYLOAD, 32'd10);
    expect_reg(REG_MAX_PAYLOAD, 32'd10);
    check(cfg.max_payload_log2 == 4'd10, "cfg max payload");
    write_reg(REG_WINDOW, 32'd0);
    expect_reg(REG_WINDOW, 32'd1);
    write_reg(REG_WINDOW, 32'd1000);
    expect_reg(REG_WINDOW, 32'd256);
    write_reg(REG_WINDOW, 32'd77);
    expect_reg(REG_WINDOW, 32'd77);
    write_reg(REG_CTX_BASE_LO, 32'h1234_5680);
    write_reg(REG_CTX_BASE_HI, 32'h0000_00AB);
    write_reg(REG_RGN_BASE_LO, 32'h8765_4320);
    write_reg(REG_RGN_BASE_HI, 32'h0000_00CD);
    check(cfg.ctx_base == 64'hAB_1234_5680 && cfg.region_base == 64'hCD_8765_4320, "cfg bases");
    expect_reg(REG_CTX_BASE_LO, 32'h1234_5680);
    expect_reg(REG_RGN_BASE_HI, 32'hCD);
    write_reg(REG_ACK_COUNT, 32'h1FF);
    expect_reg(REG_ACK_COUNT, 32'hFF);
    write_reg(REG_ACK_TIMER, 32'h12345);
    expect_reg(REG_ACK_TIMER, 32'h2345);
    write_reg(REG_RETRY_TIMEOUT, 32'hAB12_3456);
    expect_reg(REG_RETRY_TIMEOUT, 32'h12_3456);
    write_reg(REG_RETRY_LIMIT, 32'h13);
    expect_reg(REG_RETRY_LIMIT, 32'h3);
    write_reg(REG_BACKOFF, 32'h1_0040);
    expect_reg(REG_BACKOFF, 32'h40);
    write_reg(REG_INT_ENABLE, 32'hFF);
    expect_reg(REG_INT_ENABLE, 32'h1F);
    write_reg(REG_INT_ENABLE, 32'h0);
    write_reg(REG_INT_ADDR_LO, 32'h0000_0048);
    write_reg(REG_INT_ADDR_HI, 32'h0000_0001);
    write_reg(REG_INT_DATA, 32'hDEAD_BEEF);
    expect_reg(REG_INT_ADDR_LO, 32'h48);
    expect_reg(REG_INT_ADDR_HI, 32'h1);
    expect_reg(REG_INT_DATA, 32'hDEAD_BEEF);
    write_reg(REG_VERSION, 32'h0);
    expect_reg(REG_VERSION, 32'h5148_0100);
    write_reg(REG_CTRL, 32'h1);
    expect_reg(REG_CTRL, 32'h1);
    check(cfg.enable == 1'b1, "cfg enable");
    write_reg(REG_TPT_FLUSH, 32'h1);
    wait_cycles(2);
    check(tpt_flushes == 1, "TPT flush pulses once");

    $display("unmapped addresses");
    expect_decerr(16'h0018);
    expect_decerr(16'h0068);
    expect_decerr(16'h0100);
    expect_decerr(REG_STAT_BASE + 16'h80);
    expect_decerr(REG_INLINE_BASE + 16'h4C);
    expect_decerr(REG_INLINE_BASE + 16'h37C);
    expect_decerr(REG_CQ_BASE + 16'h800);
    expect_decerr(REG_NQ_BASE + 16'h800);
    expect_decerr(REG_RRING_BASE + 16'h800);
    expect_decerr(16'hFFFC);

    $display("forwarded registers");
    write_reg(REG_CTX_CMD, 32'h8000_0042);
    expect_reg(REG_CTX_CMD_STATUS, {16'hC7C7, REG_CTX_CMD_STATUS});
    expect_reg(REG_RRING_BASE + 16'h7F0, {16'hA9A9, REG_RRING_BASE + 16'h7F0});
    write_reg(REG_RRING_BASE + 16'h10, 32'h0000_1234);
    expect_reg(REG_RRING_BASE + 16'h10, {16'hA9A9, REG_RRING_BASE + 16'h10});
    expect_reg(REG_RRING_BASE + 16'h30, {16'hA9A9, REG_RRING_BASE + 16'h30});
    expect_reg(REG_RRING_BASE + 16'h14, {16'hA9A9, REG_RRING_BASE + 16'h14});
    expect_reg(REG_NQ_BASE + 16'h4, 32'h0);
    check(ctx_wr_addr.size() == 1 && ctx_wr_addr[0] == REG_CTX_CMD &&
          ctx_wr_data[0] == 32'h8000_0042, "CTX_CMD forwarded");
    check(place_wr_addr.size() == 1 && place_wr_addr[0] == REG_RRING_BASE + 16'h10 &&
          place_wr_data[0] == 32'h1234, "ring register forwarded");
  endtask

  // Write throughput and doorbell back-pressure
  task automatic test_doorbells();
    int unsigned cycles = 0;
    int unsigned sent = 0;
    int unsigned low_while_full = 0;
    logic [31:0] value;
    logic [1:0] resp;
    $display("doorbells");
    db_enable = 1'b0;
    db_seen.delete();
    write_reg(REG_CTRL, 32'h3);
    fork
      begin
        @(negedge clk);
        while (sent < 24) begin
          awvalid = 1'b1;
          wvalid = 1'b1;
          awaddr = REG_DOORBELL;
          wdata = {16'(sent + 100), 16'(sent * 3)};
          wstrb = 4'hF;
          #0.5;
          if (awready && wready) sent++;
          else if (sent >= 16) low_while_full++;
          @(negedge clk);
          cycles++;
        end
        awvalid = 1'b0;
        wvalid = 1'b0;
      end
      begin
        wait_cycles(60);
        lite_read(REG_DB_STATUS, value, resp);
        check(value[4:0] == 5'd16, "DB_STATUS shows a full queue");
        db_enable = 1'b1;
      end
    join
    check(low_while_full > 0, "AWREADY low while the doorbell queue is full");
    wait_cycles(40);
    check(db_seen.size() == 24, "every doorbell delivered");
    foreach (db_seen[i]) begin
      check(db_seen[i].conn == 16'(i + 100) && db_seen[i].pi == 16'(i * 3) && !db_seen[i].is_inline,
            "doorbell content and order");
    end
    expect_reg(stat_addr(EV_DOORBELL), 32'd24);

    // One write per cycle when nothing holds it back
    lite_random_ready = 1'b0;
    wait_cycles(2);
    cycles = 0;
    sent = 0;
    @(negedge clk);
    while (sent < 32) begin
      awvalid = 1'b1;
      wvalid = 1'b1;
      awaddr = REG_NODE_ID;
      wdata = 32'(sent);
      #0.5;
      if (awready && wready) sent++;
      @(negedge clk);
      cycles++;
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    check(cycles <= 33, $sformatf("32 writes took %0d cycles", cycles));
    lite_random_ready = 1'b1;
    expect_reg(REG_NODE_ID, 32'd31);
  endtask

  task automatic test_inline();
    logic [511:0] expected;
    logic [511:0] data;
    logic [31:0] value;
    logic [1:0] resp;
    $display("inline windows");
    db_seen.delete();
    write_reg(REG_CTRL, 32'h3);
    expected = '0;
    for (int unsigned w = 0; w < 16; w++) begin
      write_reg(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE + 4 * w), 32'h0);
    end
    for (int unsigned w = 0; w < 16; w++) begin
      logic [31:0] word = $urandom;
      logic [3:0] strb = (w % 5 == 0) ? 4'b0101 : 4'hF;
      lite_write(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE + 4 * w), word, strb, resp);
      check(resp == 2'b00, "inline data write OKAY");
      for (int b = 0; b < 4; b++) if (strb[b]) expected[w*32+b*8+:8] = word[b*8+:8];
    end
    write_reg(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE + INLINE_LEN_OFF), 32'd100);
    write_reg(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE + INLINE_DB_OFF), 32'h0007_0009);
    wait_cycles(10);
    check(db_seen.size() == 1 && db_seen[0].is_inline && db_seen[0].window == 3'd2 &&
          db_seen[0].len == 7'd64 && db_seen[0].conn == 16'd7 && db_seen[0].pi == 16'd9,
          "inline doorbell");
    expect_reg(REG_DB_STATUS, 32'h0000_0400);
    inline_read(2, data);
    check(data == expected, "inline window content");

    // Busy window: data and doorbell are not taken into the window
    write_reg(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE), 32'hFFFF_FFFF);
    write_reg(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE + INLINE_DB_OFF), 32'h0007_000A);
    wait_cycles(10);
    inline_read(2, data);
    check(data == expected, "busy window unchanged");
    check(db_seen.size() == 2 && !db_seen[1].is_inline && db_seen[1].pi == 16'd10,
          "doorbell on a busy window goes as a plain doorbell");
    expect_reg(stat_addr(EV_DB_OVERFLOW), 32'd2);
    lite_read(REG_INT_STATUS, value, resp);
    check(value[INT_DB_OVERFLOW] == 1'b1, "INT_STATUS.DB_OVERFLOW");
    write_reg(REG_INT_STATUS, 32'h1F);
    expect_reg(REG_INT_STATUS, 32'h0);

    inline_release(2);
    expect_reg(REG_DB_STATUS, 32'h0);
    write_reg(REG_INLINE_BASE + 16'(2 * INLINE_STRIDE + 4), 32'h1234_5678);
    expected[63:32] = 32'h1234_5678;
    inline_read(2, data);
    check(data == expected, "window writable after release");

    // Release by qh_sq when the doorbell does not take the fast path
    write_reg(REG_INLINE_BASE + 16'(5 * INLINE_STRIDE + INLINE_DB_OFF), 32'h0007_000C);
    wait_cycles(10);
    expect_reg(REG_DB_STATUS, 32'h0000_2000);
    inline_drop(5);
    expect_reg(REG_DB_STATUS, 32'h0);
  endtask

  // Completion rings and the error interrupt
  task automatic test_cq();
    logic [AXI_AW-1:0] base5 = 64'h0000_0002_0030_0020;
    logic [AXI_AW-1:0] base9 = 64'h0000_0003_0000_0000;
    int unsigned accepted = 0;
    $display("completion queues");
    write_reg(REG_CTRL, 32'h3);
    write_reg(REG_INT_STATUS, 32'h1F);
    write_reg(REG_INT_ADDR_LO, 32'h0000_0048);
    write_reg(REG_INT_ADDR_HI, 32'h0000_0001);
    write_reg(REG_INT_DATA, 32'hDEAD_BEEF);
    write_reg(REG_INT_ENABLE, 32'h1 << INT_CQ_OVERFLOW);
    write_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_BASE_LO_OFF), base5[31:0]);
    write_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_BASE_HI_OFF), base5[63:32]);
    write_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_SIZE_OFF), 32'd2);
    write_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_CTRL_OFF), 32'h0000_0A01);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_BASE_LO_OFF), base5[31:0]);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_BASE_HI_OFF), base5[63:32]);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_SIZE_OFF), 32'd2);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_CTRL_OFF), 32'h0000_0A01);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_PI_OFF), 32'd0);
    cqe_taken.delete();

    // First pass, four entries of a four-entry ring
    fork
      begin
        push_rel(6'd5, random_cqe());
        push_rel(6'd5, random_cqe());
      end
      begin
        push_reseq(6'd5, random_cqe());
        push_reseq(6'd5, random_cqe());
      end
    join
    wait_cycles(300);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_PI_OFF), 32'd4);
    check(cqe_taken.size() == 4, "four entries taken");

    // The armed CQ notified its disabled NQ 10 once, which dropped the entry
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_CTRL_OFF), 32'h0000_0A00);
    expect_reg(REG_NQ_BASE + 16'(10 * NQ_STRIDE + NQ_OVF_OFF), 32'h8000_0001);
    expect_reg(stat_addr(EV_NQ_OVERFLOW), 32'd1);
    expect_reg(REG_INT_STATUS, 32'h1 << INT_NQ_OVERFLOW);
    write_reg(REG_INT_STATUS, 32'h1 << INT_NQ_OVERFLOW);
    write_reg(REG_NQ_BASE + 16'(10 * NQ_STRIDE + NQ_OVF_OFF), 32'h0);
    foreach (cqe_taken[i]) begin
      qh_cqe_t e = cqe_taken[i].cqe;
      e.phase = 1'b1;
      check(mem_entry(base5 + 64'(32 * i)) == e, $sformatf("entry %0d, first pass", i));
    end

    // Full ring drops, counts and interrupts
    push_rel(6'd5, random_cqe());
    wait_cycles(300);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_OVF_OFF), 32'd1);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_PI_OFF), 32'd4);
    expect_reg(stat_addr(EV_CQ_OVERFLOW), 32'd1);
    expect_reg(REG_INT_STATUS, 32'h1 << INT_CQ_OVERFLOW);
    check(mem_word(64'h1_0000_0048) == 32'hDEAD_BEEF, "interrupt word written");
    check(mem_word(64'h1_0000_0044) != 32'hDEAD_BEEF, "interrupt strobes limited to its word");

    // Second pass after software frees three slots
    write_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_CI_OFF), 32'd3);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_CI_OFF), 32'd3);
    cqe_taken.delete();
    push_reseq(6'd5, random_cqe());
    push_rel(6'd5, random_cqe());
    push_reseq(6'd5, random_cqe());
    wait_cycles(300);
    expect_reg(REG_CQ_BASE + 16'(5 * CQ_STRIDE + CQ_PI_OFF), 32'd7);
    foreach (cqe_taken[i]) begin
      qh_cqe_t e = cqe_taken[i].cqe;
      e.phase = 1'b0;
      check(mem_entry(base5 + 64'(32 * i)) == e, $sformatf("entry %0d, second pass", i));
    end

    // A disabled CQ drops, once its WQE read is back
    push_rel(6'd6, random_cqe());
    wait_cycles(300);
    expect_reg(REG_CQ_BASE + 16'(6 * CQ_STRIDE + CQ_OVF_OFF), 32'd1);
    write_reg(REG_CQ_BASE + 16'(6 * CQ_STRIDE + CQ_OVF_OFF), 32'd0);
    expect_reg(REG_CQ_BASE + 16'(6 * CQ_STRIDE + CQ_OVF_OFF), 32'd0);
    write_reg(REG_INT_STATUS, 32'h1 << INT_CQ_OVERFLOW);
    expect_reg(REG_INT_STATUS, 32'h0);

    // Many entries from both producers, in the order taken
    write_reg(REG_CQ_BASE + 16'(9 * CQ_STRIDE + CQ_BASE_LO_OFF), base9[31:0]);
    write_reg(REG_CQ_BASE + 16'(9 * CQ_STRIDE + CQ_BASE_HI_OFF), base9[63:32]);
    write_reg(REG_CQ_BASE + 16'(9 * CQ_STRIDE + CQ_SIZE_OFF), 32'd6);
    cqe_taken.delete();
    fork
      for (int i = 0; i < 50; i++) push_rel(6'd9, random_cqe());
      for (int i = 0; i < 50; i++) push_reseq(6'd9, random_cqe());
    join
    wait_cycles(400);
    expect_reg(REG_CQ_BASE + 16'(9 * CQ_STRIDE + CQ_PI_OFF), 32'd64);
    expect_reg(REG_CQ_BASE + 16'(9 * CQ_STRIDE + CQ_OVF_OFF), 32'd36);
    for (int i = 0; i < 64; i++) begin
      qh_cqe_t e = cqe_taken[i].cqe;
      e.phase = 1'b1;
      check(mem_entry(base9 + 64'(32 * i)) == e, $sformatf("ring 9 entry %0d", i));
    end
    accepted = cqe_taken.size();
    check(accepted == 100, "every entry taken");
    expect_reg(stat_addr(EV_CQ_OVERFLOW), 32'd38);
    expect_reg(REG_INT_STATUS, 32'h1 << INT_CQ_OVERFLOW);
    write_reg(REG_INT_STATUS, 32'h1F);
  endtask

  // Random traffic from every client, with error responses
  task automatic test_traffic();
    logic [31:0] value;
    logic [1:0] resp;
    $display("arbiter traffic");
    write_reg(REG_CTRL, 32'h3);
    u_rd_ctx.region = 64'h0000_0010_0000_0000;
    u_rd_sq.region = 64'h0000_0011_0000_0000;
    u_rd_tx.region = 64'h0000_0012_0000_0000;
    u_rd_tpt.region = 64'h0000_0013_0000_0000;
    u_wr_ctx.region = 64'h0000_0020_0000_0000;
    u_wr_place.region = 64'h0000_0021_0000_0000;
    u_rd_resp.region = 64'h0000_0014_0000_0000;
    u_wr_resp.region = 64'h0000_0022_0000_0000;
    u_rd_tpt.error_pct = 10;
    u_wr_place.error_pct = 10;
    u_rd_tx.rate_pct = 90;
    u_wr_place.rate_pct = 90;
    set_traffic(1);
    wait_cycles(4000);
    set_traffic(0);
    wait_quiet();
    client_errors();
    check_written();
    check(u_rd_tpt.error_beats == qh_tb_pkg::mem_counts[0].rd_error_beats && qh_tb_pkg::mem_counts[0].rd_error_beats > 0,
          "read errors reach the client");
    lite_read(stat_addr(EV_AXI_RD_ERROR), value, resp);
    check(value == qh_tb_pkg::mem_counts[0].rd_error_beats, $sformatf("read error count %0d, memory gave %0d",
                                                   value, qh_tb_pkg::mem_counts[0].rd_error_beats));
    lite_read(stat_addr(EV_AXI_WR_ERROR), value, resp);
    check(value == qh_tb_pkg::mem_counts[0].wr_error_resps && value > 0,
          $sformatf("write error count %0d, memory gave %0d", value, qh_tb_pkg::mem_counts[0].wr_error_resps));
    expect_reg(REG_INT_STATUS, 32'h1 << INT_AXI_ERROR);
    write_reg(REG_INT_STATUS, 32'h1F);
    $display("  reads %0d %0d %0d %0d %0d, writes %0d %0d %0d, open at most %0d reads %0d writes",
             u_rd_ctx.completed, u_rd_sq.completed, u_rd_tx.completed, u_rd_tpt.completed,
             u_rd_resp.completed, u_wr_ctx.completed, u_wr_place.completed, u_wr_resp.completed,
             u_mem.max_rd_open, u_mem.max_wr_open);
    check(u_rd_resp.completed > 0 && u_wr_resp.completed > 0, "responder clients served");
    check(u_mem.max_rd_open == AXI_MAX_RD && u_mem.max_wr_open > 10,
          "many transactions open at once");
  endtask

  // rst_n alone in mid-burst
  task automatic test_reset_in_traffic();
    int unsigned guard = 0;
    int unsigned zero_before;
    int unsigned bursts_before;
    logic [31:0] value;
    logic [1:0] resp;
    $display("rst_n in mid-burst");
    u_rd_tpt.error_pct = 0;
    u_wr_place.error_pct = 0;
    qh_tb_pkg::knobs.lat_min[0] = 100;
    qh_tb_pkg::knobs.lat_max[0] = 400;
    zero_before = u_mem.zero_strobe_beats;
    write_reg(REG_RRING_BASE + 16'hA8, 32'h0000_0077);
    write_reg(nq_reg(30, NQ_THRESH_OFF), 32'd9);
    write_reg(cq_reg(40, CQ_CTRL_OFF), 32'h0000_1F01);
    expect_reg(REG_RRING_BASE + 16'hA8, {16'hA9A9, REG_RRING_BASE + 16'hA8});
    set_traffic(1);
    wait_cycles(1500);

    // Wait for a client burst part way through its beats
    while (!(u_host.u_wr_arb.order_valid && u_host.u_wr_arb.beat != '0 &&
             u_host.u_wr_arb.head_client != 3'd3 && u_host.u_wr_arb.head_client != 3'd2) &&
           guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 10000, "found a burst in progress");
    check(!u_host.u_rd_arb.idle, "reads open at the reset");
    bursts_before = u_mem.w_bursts;
    set_traffic(0);
    rst_n = 1'b0;
    wait_cycles(4);

    // An access in the first cycle after the reset
    rst_n = 1'b1;
    arvalid = 1'b1;
    araddr = REG_WINDOW;
    #0.5;
    check(!arready && !awready && !wready, "slave not ready in the cycle rst_n rises");
    lite_read(REG_WINDOW, value, resp);
    check(value == 32'd256 && resp == 2'b00, "first read after reset");
    check(u_host.drain_q, "still draining");
    // The ring registers are reset in qh_place, which this testbench models without state
    expect_reg(REG_RRING_BASE + 16'hA8, {16'hA9A9, REG_RRING_BASE + 16'hA8});
    expect_reg(nq_reg(30, NQ_THRESH_OFF), 32'd1);
    expect_reg(cq_reg(40, CQ_CTRL_OFF), 32'h0);
    set_traffic(1);
    wait_cycles(3000);
    set_traffic(0);
    wait_quiet();
    client_errors();
    check_written();
    check(u_mem.zero_strobe_beats > zero_before, "the open burst was closed with zero strobes");
    $display("  %0d zero-strobe beats, %0d bursts before the reset, %0d after",
             u_mem.zero_strobe_beats - zero_before, bursts_before, u_mem.w_bursts - bursts_before);
    check(qh_tb_pkg::mem_counts[0].aw_count == u_mem.w_bursts, "every address has its full burst");
  endtask

  // ---------------------------------------------------------------------------
  // Notification queues and their interrupts
  // ---------------------------------------------------------------------------

  // Rings and interrupt words of these tests, one region each
  localparam logic [AXI_AW-1:0] CQ_RINGS = 64'h0000_0007_0000_0000;
  localparam logic [AXI_AW-1:0] NQ_RINGS = 64'h0000_0008_0000_0000;
  localparam logic [AXI_AW-1:0] INT_WORDS = 64'h0000_0009_0000_0000;

  // With the interrupt writer and the arbiter idle
  localparam int unsigned COUNT_LATENCY = 8;
  localparam int unsigned TIMER_SLACK = 40;

  function automatic logic [AXIL_AW-1:0] cq_reg(input int unsigned q, input int unsigned offset);
    return REG_CQ_BASE + AXIL_AW'(q * CQ_STRIDE + offset);
  endfunction

  function automatic logic [AXIL_AW-1:0] nq_reg(input int unsigned n, input int unsigned offset);
    return REG_NQ_BASE + AXIL_AW'(n * NQ_STRIDE + offset);
  endfunction

  function automatic logic [AXI_AW-1:0] cq_ring(input int unsigned q);
    return CQ_RINGS + AXI_AW'(q) * 64'h1_0000;
  endfunction

  function automatic logic [AXI_AW-1:0] nq_ring(input int unsigned n);
    return NQ_RINGS + AXI_AW'(n) * 64'h1_0000;
  endfunction

  function automatic logic [AXI_AW-1:0] int_word(input int unsigned n);
    return INT_WORDS + AXI_AW'(n) * 64'h100 + 64'h24;
  endfunction

  task automatic setup_cq(input int unsigned q, input int unsigned size_log2);
    logic [AXI_AW-1:0] base = cq_ring(q);
    write_reg(cq_reg(q, CQ_BASE_LO_OFF), base[31:0]);
    write_reg(cq_reg(q, CQ_BASE_HI_OFF), base[63:32]);
    write_reg(cq_reg(q, CQ_SIZE_OFF), 32'(size_log2));
  endtask

  task automatic arm_cq(input int unsigned q, input int unsigned n);
    write_reg(cq_reg(q, CQ_CTRL_OFF), (32'(n) << CQ_CTRL_NQ_LSB) | (32'h1 << CQ_CTRL_ARM));
  endtask

  task automatic setup_nq(input int unsigned n, input int unsigned size_log2,
                          input int unsigned thresh, input int unsigned timer);
    logic [AXI_AW-1:0] base = nq_ring(n);
    logic [AXI_AW-1:0] addr = int_word(n);
    write_reg(nq_reg(n, NQ_BASE_LO_OFF), base[31:0]);
    write_reg(nq_reg(n, NQ_BASE_HI_OFF), base[63:32]);
    write_reg(nq_reg(n, NQ_INT_ADDR_LO_OFF), addr[31:0]);
    write_reg(nq_reg(n, NQ_INT_ADDR_HI_OFF), addr[63:32]);
    write_reg(nq_reg(n, NQ_INT_DATA_OFF), 32'h1A00_0000 | 32'(n));
    write_reg(nq_reg(n, NQ_THRESH_OFF), 32'(thresh));
    write_reg(nq_reg(n, NQ_TIMER_OFF), 32'(timer));
    write_reg(nq_reg(n, NQ_SIZE_OFF), 32'(size_log2));
  endtask

  function automatic logic [63:0] mem_nqe(input int unsigned n, input int unsigned slot);
    logic [AXI_AW-1:0] addr = nq_ring(n) + AXI_AW'(8 * slot);
    logic [AXI_DW-1:0] line = u_mem.read_line(addr[AXI_AW-1:6]);
    return line[addr[5:3]*64+:64];
  endfunction

  function automatic logic [63:0] nqe_value(input int unsigned q, input bit phase);
    return {phase, 57'd0, 6'(q)};
  endfunction

  function automatic bit in_region(input logic [AXI_AW-1:0] addr, input logic [AXI_AW-1:0] base);
    return addr[AXI_AW-1:32] == base[AXI_AW-1:32];
  endfunction

  // Writes logged from index first on the line of addr
  function automatic int unsigned writes_to(input logic [AXI_AW-1:0] addr,
                                            input int unsigned first);
    int unsigned n = 0;
    for (int unsigned i = first; i < writes.size(); i++) begin
      if (writes[i].addr[AXI_AW-1:6] == addr[AXI_AW-1:6]) n++;
    end
    return n;
  endfunction

  function automatic int last_write_to(input logic [AXI_AW-1:0] addr, input int unsigned first);
    int found = -1;
    for (int unsigned i = first; i < writes.size(); i++) begin
      if (writes[i].addr[AXI_AW-1:6] == addr[AXI_AW-1:6]) found = int'(i);
    end
    return found;
  endfunction

  // The B cycle of the newest notification entry written to NQ n from index first on
  function automatic longint last_nqe_b(input int unsigned n, input int unsigned first);
    longint b = -1;
    for (int unsigned i = first; i < writes.size(); i++) begin
      if (writes[i].addr[AXI_AW-1:16] == nq_ring(n) >> 16) b = writes[i].b_cycle;
    end
    return b;
  endfunction

  // Until every logged write has its B response and 40 quiet cycles have passed
  task automatic wait_writes_done();
    int unsigned quiet = 0;
    int unsigned seen = writes.size();
    int unsigned waited = 0;
    while (quiet < 40 && waited < 5000) begin
      bit open = 0;
      @(negedge clk);
      waited++;
      foreach (writes[i]) if (writes[i].b_cycle < 0) open = 1;
      if (open || writes.size() != seen) quiet = 0;
      else quiet++;
      seen = writes.size();
    end
    check(waited < 5000, "writes settled");
  endtask

  task automatic wait_write(input logic [AXI_AW-1:0] addr, input int unsigned first,
                            input int unsigned count, input int unsigned limit);
    int unsigned waited = 0;
    while (writes_to(addr, first) < count && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Each entry is presented on AXI only after the B response of what it reports: a notification
  // entry after its completion entry, an interrupt after every notification entry of its NQ
  // before it. The tests space their entries, so every earlier write is a covered one.
  task automatic check_order(input int unsigned first);
    int unsigned checked = 0;
    for (int unsigned j = first; j < writes.size(); j++) begin
      write_t w = writes[j];
      if (in_region(w.addr, NQ_RINGS)) begin
        logic [63:0] entry = w.data[w.addr[5:3]*64+:64];
        int unsigned q = int'(entry[CQ_W-1:0]);
        for (int i = int'(j) - 1; i >= int'(first); i--) begin
          if (writes[i].addr[AXI_AW-1:16] == cq_ring(q) >> 16) begin
            check(writes[i].b_cycle >= 0 && writes[i].b_cycle < write_first(w),
                  $sformatf("NQ entry for CQ %0d presented at %0d, its CQ entry's B at %0d", q,
                            write_first(w), writes[i].b_cycle));
            checked++;
            break;
          end
        end
      end
      if (in_region(w.addr, INT_WORDS)) begin
        int unsigned n = int'(w.addr[15:8]);
        for (int unsigned i = first; i < j; i++) begin
          if (writes[i].addr[AXI_AW-1:16] == nq_ring(n) >> 16) begin
            check(writes[i].b_cycle >= 0 && writes[i].b_cycle < write_first(w),
                  $sformatf("NQ %0d interrupt presented at %0d, an entry's B at %0d", n,
                            write_first(w), writes[i].b_cycle));
            checked++;
          end
        end
      end
    end
    check(checked > 0, "ordering checked on some writes");
    $display("  %0d write orderings checked", checked);
  endtask

  // Interrupt writes carry the NQ's data in the lane of its address
  task automatic check_interrupts(input int unsigned n, input int unsigned first,
                                  input int unsigned expected);
    int unsigned seen = 0;
    logic [AXI_AW-1:0] addr = int_word(n);
    for (int unsigned i = first; i < writes.size(); i++) begin
      if (writes[i].addr[AXI_AW-1:6] != addr[AXI_AW-1:6]) continue;
      seen++;
      check(writes[i].addr[5:0] == 6'd0 && writes[i].strb == (64'hF << (4 * addr[5:2])) &&
            writes[i].data[addr[5:2]*32+:32] == (32'h1A00_0000 | 32'(n)),
            $sformatf("NQ %0d interrupt write shape", n));
    end
    check(seen == expected, $sformatf("NQ %0d: %0d interrupts, expected %0d", n, seen, expected));
  endtask

  task automatic test_nq_entries();
    logic [AXI_AW-1:0] error_addr = INT_WORDS + 64'h1_0000_1008;
    int unsigned first = writes.size();
    $display("notification entries");
    write_reg(REG_CTRL, 32'h3);
    write_reg(REG_INT_STATUS, 32'h1F);
    setup_cq(12, 4);
    setup_cq(13, 4);
    setup_nq(3, 2, 1, 0);
    expect_reg(nq_reg(3, NQ_BASE_LO_OFF), nq_ring(3) & 32'hFFFF_FFF8);
    expect_reg(nq_reg(3, NQ_BASE_HI_OFF), 32'h8);
    expect_reg(nq_reg(3, NQ_SIZE_OFF), 32'd2);
    expect_reg(nq_reg(3, NQ_INT_ADDR_LO_OFF), int_word(3) & 32'hFFFF_FFFF);
    expect_reg(nq_reg(3, NQ_INT_ADDR_HI_OFF), 32'h9);
    expect_reg(nq_reg(3, NQ_INT_DATA_OFF), 32'h1A00_0003);
    expect_reg(nq_reg(3, NQ_THRESH_OFF), 32'd1);
    expect_reg(nq_reg(3, NQ_TIMER_OFF), 32'd0);
    expect_reg(nq_reg(3, NQ_CI_OFF), 32'h8000_0000);
    arm_cq(12, 3);
    expect_reg(cq_reg(12, CQ_CTRL_OFF), 32'h0000_0301);

    // One completion, one notification entry, one interrupt
    push_rel(6'd12, random_cqe());
    wait_writes_done();
    expect_reg(cq_reg(12, CQ_PI_OFF), 32'd1);
    expect_reg(cq_reg(12, CQ_CTRL_OFF), 32'h0000_0300);
    expect_reg(nq_reg(3, NQ_PI_OFF), 32'd1);
    check(mem_nqe(3, 0) == nqe_value(12, 1), "first notification entry");
    check_interrupts(3, first, 1);
    expect_reg(nq_reg(3, NQ_CI_OFF), 32'h0);

    // Without a re-arm the CQ stays silent
    push_reseq(6'd12, random_cqe());
    wait_writes_done();
    expect_reg(cq_reg(12, CQ_PI_OFF), 32'd2);
    expect_reg(nq_reg(3, NQ_PI_OFF), 32'd1);

    // Two CQs share the NQ while its interrupt is disarmed
    arm_cq(12, 3);
    arm_cq(13, 3);
    push_rel(6'd13, random_cqe());
    wait_writes_done();
    push_reseq(6'd12, random_cqe());
    wait_writes_done();
    expect_reg(nq_reg(3, NQ_PI_OFF), 32'd3);
    check(mem_nqe(3, 1) == nqe_value(13, 1), "entry of CQ 13");
    check(mem_nqe(3, 2) == nqe_value(12, 1), "entry of CQ 12");
    check_interrupts(3, first, 1);

    // A CI write with the arm bit interrupts at once for the waiting entries
    write_reg(nq_reg(3, NQ_CI_OFF), 32'h8000_0000);
    wait_cycles(100);
    check_interrupts(3, first, 2);
    write_reg(nq_reg(3, NQ_CI_OFF), 32'h0000_0003);
    expect_reg(nq_reg(3, NQ_CI_OFF), 32'h0000_0003);

    // Slot 3 ends the first pass, slot 0 starts the second with phase 0
    arm_cq(13, 3);
    push_rel(6'd13, random_cqe());
    wait_writes_done();
    arm_cq(13, 3);
    push_rel(6'd13, random_cqe());
    wait_writes_done();
    expect_reg(nq_reg(3, NQ_PI_OFF), 32'd5);
    check(mem_nqe(3, 3) == nqe_value(13, 1), "last slot of the first pass");
    check(mem_nqe(3, 0) == nqe_value(13, 0), "first slot of the second pass");
    check_interrupts(3, first, 2);

    // Full ring: two more fit and the third is dropped, flagged and counted
    write_reg(REG_INT_ADDR_LO, error_addr[31:0]);
    write_reg(REG_INT_ADDR_HI, error_addr[63:32]);
    write_reg(REG_INT_DATA, 32'hE000_0001);
    write_reg(REG_INT_ENABLE, 32'h1 << INT_NQ_OVERFLOW);
    for (int i = 0; i < 3; i++) begin
      arm_cq(12, 3);
      push_rel(6'd12, random_cqe());
      wait_writes_done();
    end
    expect_reg(cq_reg(12, CQ_PI_OFF), 32'd6);
    expect_reg(nq_reg(3, NQ_PI_OFF), 32'd7);
    check(mem_nqe(3, 1) == nqe_value(12, 0), "second pass, slot 1");
    check(mem_nqe(3, 2) == nqe_value(12, 0), "second pass, slot 2");
    check(mem_nqe(3, 3) == nqe_value(13, 1), "slot 3 not overwritten by the dropped entry");
    expect_reg(nq_reg(3, NQ_OVF_OFF), 32'h8000_0001);
    expect_reg(stat_addr(EV_NQ_OVERFLOW), 32'd1);
    expect_reg(REG_INT_STATUS, 32'h1 << INT_NQ_OVERFLOW);
    check(writes_to(error_addr, first) == 1 && mem_word(error_addr) == 32'hE000_0001,
          "error interrupt for the overflow");
    write_reg(nq_reg(3, NQ_OVF_OFF), 32'h0);
    expect_reg(nq_reg(3, NQ_OVF_OFF), 32'h0);
    write_reg(REG_INT_STATUS, 32'h1F);
    write_reg(REG_INT_ENABLE, 32'h0);
    check_interrupts(3, first, 2);
    check_order(first);
  endtask

  task automatic test_nq_coalescing();
    int unsigned first = writes.size();
    int last;
    longint latency;
    longint entry_b;
    $display("interrupt coalescing");
    for (int q = 20; q < 32; q++) setup_cq(q, 2);

    // By count: the fourth entry fires
    setup_nq(7, 4, 4, 0);
    for (int q = 20; q < 23; q++) begin
      arm_cq(q, 7);
      push_rel(6'(q), random_cqe());
      wait_writes_done();
    end
    wait_cycles(300);
    check_interrupts(7, first, 0);
    arm_cq(23, 7);
    push_rel(6'(23), random_cqe());
    wait_write(int_word(7), first, 1, 1000);
    last = last_write_to(int_word(7), first);
    check(last >= 0, "count interrupt written");
    if (last >= 0) begin
      latency = write_first(writes[last]) - last_nqe_b(7, first);
      $display("  count interrupt %0d cycles after the B of the fourth entry", latency);
      check(latency > 0 && latency <= longint'(COUNT_LATENCY), "count interrupt latency");
    end
    expect_reg(nq_reg(7, NQ_PI_OFF), 32'd4);
    check_interrupts(7, first, 1);

    // By timer: one entry fires TIMER cycles after its B response
    setup_nq(8, 4, 100, 500);
    arm_cq(24, 8);
    push_rel(6'(24), random_cqe());
    wait_write(int_word(8), first, 1, 2000);
    last = last_write_to(int_word(8), first);
    check(last >= 0, "timer interrupt written");
    if (last >= 0) begin
      latency = write_first(writes[last]) - last_nqe_b(8, first);
      $display("  timer interrupt %0d cycles after the B of its entry, TIMER 500", latency);
      check(latency >= 500 && latency <= 500 + longint'(TIMER_SLACK), "timer interrupt latency");
    end

    // A later entry does not restart the timer
    write_reg(nq_reg(8, NQ_CI_OFF), 32'h8000_0001);
    arm_cq(25, 8);
    push_rel(6'(25), random_cqe());
    wait_writes_done();
    entry_b = last_nqe_b(8, first);
    while (cycle < entry_b + 150) @(negedge clk);
    arm_cq(26, 8);
    push_rel(6'(26), random_cqe());
    wait_write(int_word(8), first, 2, 2000);
    last = last_write_to(int_word(8), first);
    check(writes_to(int_word(8), first) == 2, "second timer interrupt written");
    if (last >= 0) begin
      latency = write_first(writes[last]) - entry_b;
      $display("  timer interrupt %0d cycles after the B of the older of two entries", latency);
      check(latency >= 500 && latency <= 500 + longint'(TIMER_SLACK), "timer runs from the older");
    end

    // An expired timer waits for the re-arm and then fires at once
    arm_cq(27, 8);
    push_rel(6'(27), random_cqe());
    wait_cycles(900);
    check_interrupts(8, first, 2);
    write_reg(nq_reg(8, NQ_CI_OFF), 32'h0000_0003);
    wait_cycles(100);
    check_interrupts(8, first, 2);
    write_reg(nq_reg(8, NQ_CI_OFF), 32'h8000_0003);
    wait_cycles(TIMER_SLACK + 20);
    check_interrupts(8, first, 3);

    // TIMER 0 turns the timer off
    write_reg(nq_reg(8, NQ_TIMER_OFF), 32'd0);
    write_reg(nq_reg(8, NQ_CI_OFF), 32'h8000_0004);
    arm_cq(28, 8);
    push_rel(6'(28), random_cqe());
    wait_cycles(2000);
    check_interrupts(8, first, 3);
    expect_reg(nq_reg(8, NQ_PI_OFF), 32'd5);

    // THRESH 0 counts as 1
    write_reg(nq_reg(8, NQ_THRESH_OFF), 32'd0);
    wait_cycles(TIMER_SLACK + 20);
    check_interrupts(8, first, 4);
    check_interrupts(7, first, 1);
    check_order(first);
  endtask

  // Sixteen CQs on four NQs with random arming, entries from both producers and random memory
  // latency. Every check here holds whatever the interleaving.
  task automatic test_nq_random();
    int unsigned first = writes.size();
    int unsigned arms[N_CQS];
    int unsigned posted[N_CQS];
    int unsigned entries[N_NQS];
    int unsigned interrupts[N_NQS];
    bit done = 0;
    $display("notification queues under random traffic");
    foreach (arms[q]) arms[q] = 0;
    for (int q = 32; q < 48; q++) setup_cq(q, 6);
    for (int n = 16; n < 20; n++) setup_nq(n, 8, 1 + $urandom % 6, ($urandom % 2) * 200);
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          push_rel(6'(32 + $urandom % 16), random_cqe());
          wait_cycles($urandom % 12);
        end
      end
      begin
        for (int i = 0; i < 200; i++) begin
          push_reseq(6'(32 + $urandom % 16), random_cqe());
          wait_cycles($urandom % 12);
        end
      end
      begin
        while (!done) begin
          int unsigned q = 32 + $urandom % 16;
          arm_cq(q, 16 + q % 4);
          arms[q]++;
          if ($urandom % 4 == 0) write_reg(nq_reg(16 + $urandom % 4, NQ_CI_OFF), 32'h8000_0000);
        end
      end
      begin
        wait_cycles(3000);
        done = 1;
      end
    join
    wait_writes_done();
    wait_cycles(300);
    wait_writes_done();

    foreach (posted[q]) posted[q] = 0;
    foreach (entries[n]) entries[n] = 0;
    foreach (interrupts[n]) interrupts[n] = 0;
    for (int unsigned j = first; j < writes.size(); j++) begin
      write_t w = writes[j];
      if (in_region(w.addr, NQ_RINGS)) begin
        int unsigned n = int'(w.addr[23:16]);
        logic [AXI_AW-1:0] slot = nq_ring(n) + AXI_AW'(8 * entries[n]);
        logic [63:0] entry = w.data[slot[5:3]*64+:64];
        int unsigned q = int'(entry[CQ_W-1:0]);
        int unsigned reported = 0;
        check(w.addr == {slot[AXI_AW-1:6], 6'd0} && w.strb == 64'hFF << (8 * slot[5:3]),
              $sformatf("NQ %0d entry %0d address and strobes", n, entries[n]));
        check(entry == nqe_value(q, 1) && q >= 32 && q < 48 && 16 + q % 4 == n,
              $sformatf("NQ %0d entry %0d content %h", n, entries[n], entry));
        entries[n]++;
        posted[q]++;

        // The k-th entry of a CQ needs at least k of its completion entries written before it
        for (int unsigned i = first; i < j; i++) begin
          if (writes[i].addr[AXI_AW-1:16] == cq_ring(q) >> 16 && writes[i].b_cycle >= 0 &&
              writes[i].b_cycle < write_first(w)) begin
            reported++;
          end
        end
        check(reported >= posted[q], $sformatf(
              "NQ entry %0d of CQ %0d presented with %0d of its completion entries written",
              posted[q], q, reported));
      end
      if (in_region(w.addr, INT_WORDS)) begin
        int unsigned n = int'(w.addr[15:8]);
        int unsigned written = 0;
        interrupts[n]++;
        for (int unsigned i = first; i < j; i++) begin
          if (writes[i].addr[AXI_AW-1:16] == nq_ring(n) >> 16 && writes[i].b_cycle >= 0 &&
              writes[i].b_cycle < write_first(w)) begin
            written++;
          end
        end
        check(written >= interrupts[n], $sformatf(
              "interrupt %0d of NQ %0d presented with %0d of its entries written",
              interrupts[n], n, written));
      end
    end
    for (int n = 16; n < 20; n++) begin
      expect_reg(nq_reg(n, NQ_PI_OFF), 32'(entries[n]));
      expect_reg(nq_reg(n, NQ_OVF_OFF), 32'h0);
      for (int unsigned i = 0; i < entries[n]; i++) begin
        check(mem_nqe(n, i)[63] == 1'b1, $sformatf("NQ %0d slot %0d written", n, i));
      end
      $display("  NQ %0d: %0d entries, %0d interrupts", n, entries[n], interrupts[n]);
    end
    $display("  retires held for a full notification queue in %0d cycles, NQ writes full in %0d",
             retire_held, nq_flight_full);
    for (int q = 32; q < 48; q++) begin
      check(posted[q] <= arms[q], $sformatf("CQ %0d posted %0d times for %0d arms", q, posted[q],
                                            arms[q]));
    end
  endtask

  // Events of one kind from several units and links in one cycle all count
  task automatic test_event_counts();
    int unsigned expected[N_EVENTS];
    int unsigned raised;
    logic [31:0] value;
    logic [1:0] resp;
    $display("simultaneous events");
    write_reg(REG_CTRL, 32'h3);
    wait_cycles(4);
    foreach (expected[e]) expected[e] = 0;

    // Every source at once on two kinds
    @(negedge clk);
    for (int u = 0; u < N_EV_UNITS; u++) if (u != EVS_CQ) ev_tb[u][EV_DROP_BUSY] = 1'b1;
    ev_tb[EVS_LINK][EV_DROP_FRAMING] = 1'b1;
    ev_links[EVL_RX][EV_DROP_BUSY] = 4'b1011;
    ev_links[EVL_LINK][EV_DROP_FRAMING] = 4'b1111;
    ev_links[EVL_RX][EV_DROP_FRAMING] = 4'b0100;
    @(negedge clk);
    foreach (ev_tb[u]) ev_tb[u] = '0;
    ev_links = '0;
    expected[EV_DROP_BUSY] += N_EV_UNITS - 1 + 3;
    expected[EV_DROP_FRAMING] += 1 + 4 + 1;

    // Random raises on every source for a while
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      for (int u = 0; u < N_EV_UNITS; u++) begin
        if (u == EVS_CQ) continue;
        for (int e = EV_TX_PKT; e < N_EVENTS; e++) begin
          if (e == EV_AXI_RD_ERROR || e == EV_AXI_WR_ERROR) continue;
          ev_tb[u][e] = ($urandom % 5 == 0);
          expected[e] += ev_tb[u][e];
        end
      end
      for (int u = 0; u < N_EV_LINK_UNITS; u++) begin
        for (int e = EV_TX_PKT; e < N_EVENTS; e++) begin
          if (e == EV_AXI_RD_ERROR || e == EV_AXI_WR_ERROR) continue;
          ev_links[u][e] = 4'($urandom);
          expected[e] += $countones(ev_links[u][e]);
        end
      end
    end
    @(negedge clk);
    foreach (ev_tb[u]) ev_tb[u] = '0;
    ev_links = '0;
    wait_cycles(4);
    for (int e = 0; e < N_EVENTS; e++) begin
      lite_read(stat_addr(e), value, resp);
      check(value == expected[e], $sformatf("counter %0d reads %0d, %0d raised", e, value,
                                            expected[e]));
    end
    raised = expected[EV_DROP_BUSY];
    $display("  %0d busy drops, %0d framing drops counted", raised, expected[EV_DROP_FRAMING]);

    // A clear empties every counter
    @(negedge clk);
    ev_links[EVL_RX][EV_DROP_BUSY] = 4'b1111;
    @(negedge clk);
    ev_links = '0;
    write_reg(REG_CTRL, 32'h3);
    wait_cycles(4);
    for (int e = 0; e < N_EVENTS; e++) expect_reg(stat_addr(e), 32'h0);
    write_reg(REG_INT_STATUS, 32'h1F);
  endtask

  // Every CQ, NQ and receive-ring register after reset
  task automatic test_unit_reset_values();
    $display("unit register reset values");
    for (int unsigned q = 0; q < N_CQS; q++) begin
      for (int unsigned offset = 0; offset < CQ_STRIDE; offset += 4) begin
        expect_reg(cq_reg(q, offset), 32'h0);
      end
    end
    for (int unsigned n = 0; n < N_NQS; n++) begin
      for (int unsigned offset = 0; offset < NQ_STRIDE; offset += 4) begin
        logic [31:0] expected = '0;
        if (offset == NQ_CI_OFF) expected = 32'h8000_0000;
        if (offset == NQ_THRESH_OFF) expected = 32'd1;
        expect_reg(nq_reg(n, offset), expected);
      end
    end
    // Ring registers are reset in qh_place, and this testbench only sees them forwarded
    for (int unsigned r = 0; r < N_RRINGS; r++) begin
      for (int unsigned offset = 0; offset < 20; offset += 4) begin
        logic [AXIL_AW-1:0] addr = REG_RRING_BASE + AXIL_AW'(r * RRING_STRIDE + offset);
        expect_reg(addr, {16'hA9A9, addr});
      end
    end
  endtask

  initial begin
    repeat (5) @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    arvalid = 1'b1;
    araddr = REG_VERSION;
    #0.5;
    check(!arready, "slave not ready in the cycle reset ends");

    test_reset_values();
    test_unit_reset_values();
    test_registers();
    lite_random_ready = 1'b1;
    test_doorbells();
    test_inline();
    test_cq();
    test_nq_entries();
    test_nq_coalescing();
    test_nq_random();
    test_event_counts();
    test_traffic();
    test_reset_in_traffic();
    test_lite_reset();

    if (errors == 0) $display("PASS tb_qh_host");
    else $display("FAIL tb_qh_host: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_qh_host: timeout");
    $finish;
  end

// ---------------------------------------------------------------------------
// AXI4-Lite accesses across an rst_n pulse
// ---------------------------------------------------------------------------

  task automatic pulse_rst(input int unsigned low_cycles);
    rst_n = 1'b0;
    wait_cycles(low_cycles);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Drives the channels asked for until each is accepted
  task automatic present(input bit aw, input bit w, input bit ar, input logic [31:0] data);
    bit aw_done = !aw;
    bit w_done = !w;
    bit ar_done = !ar;
    bit aw_hs;
    bit w_hs;
    bit ar_hs;
    awaddr = REG_INT_DATA;
    wdata = data;
    wstrb = 4'hF;
    araddr = REG_VERSION;
    while (!(aw_done && w_done && ar_done)) begin
      awvalid = !aw_done;
      wvalid = !w_done;
      arvalid = !ar_done;
      #0.5;
      aw_hs = awvalid && awready;
      w_hs = wvalid && wready;
      ar_hs = arvalid && arready;
      @(negedge clk);
      if (aw_hs) aw_done = 1;
      if (w_hs) w_done = 1;
      if (ar_hs) ar_done = 1;
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
  endtask

  task automatic wait_responses(input int unsigned b_before, input int unsigned r_before,
                                input int unsigned b_count, input int unsigned r_count,
                                input string what);
    int unsigned guard = 0;
    while ((b_taken - b_before < b_count || r_taken - r_before < r_count) && guard < 400) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(20);
    if (b_taken - b_before != b_count || r_taken - r_before != r_count) begin
      $display("ERROR: %s: %0d B and %0d R taken, expected %0d and %0d", what,
               b_taken - b_before, r_taken - r_before, b_count, r_count);
      errors++;
    end
  endtask

  // Responses waiting at the reset, accesses accepted in the cycle before it, and a write whose
  // data comes after it
  task automatic test_lite_reset();
    int unsigned b_before;
    int unsigned r_before;
    int unsigned lost_before;
    $display("AXI4-Lite accesses across rst_n");
    lite_random_ready = 1'b0;
    lost_before = lite_lost;

    for (int unsigned low_cycles = 1; low_cycles <= 6; low_cycles++) begin
      b_before = b_taken;
      r_before = r_taken;
      lite_hold_ready = 1'b1;
      wait_cycles(2);
      present(1, 1, 1, 32'hC0DE_0000 + low_cycles);
      while (!(bvalid && rvalid)) @(negedge clk);
      rst_n = 1'b0;
      repeat (low_cycles) begin
        #0.5;
        check(bvalid && rvalid && bresp == 2'b00 && rresp == 2'b00 && rdata == 32'h5148_0100,
              "responses held while rst_n is low");
        @(negedge clk);
      end
      rst_n = 1'b1;
      @(negedge clk);
      lite_hold_ready = 1'b0;
      wait_responses(b_before, r_before, 1, 1, "responses presented before the reset");
      expect_reg(REG_INT_DATA, 32'h0);
    end

    for (int unsigned low_cycles = 1; low_cycles <= 6; low_cycles++) begin
      b_before = b_taken;
      r_before = r_taken;
      present(1, 1, 1, 32'hFACE_0000 + low_cycles);
      pulse_rst(low_cycles);
      wait_responses(b_before, r_before, 1, 1, "accesses accepted just before the reset");
      expect_reg(REG_INT_DATA, 32'h0);
    end

    b_before = b_taken;
    r_before = r_taken;
    present(1, 0, 0, '0);
    pulse_rst(3);
    present(0, 1, 0, 32'hDEAD_BEEF);
    wait_responses(b_before, r_before, 1, 0, "write split across the reset");
    expect_reg(REG_INT_DATA, 32'h0);
    write_reg(REG_INT_DATA, 32'h1234_5678);
    expect_reg(REG_INT_DATA, 32'h1234_5678);

    check(lite_lost == lost_before, "no response withdrawn without its handshake");
  endtask
