// Field values of markers, acknowledgments and failed descriptor reads, included in the
// qh_tb_tests class

  // LINK_MODE from 0xF0 to 0xF1, then to 0xF2 and back to 0xF0 on both nodes, with writes before
  // and after. Every marker from the design must carry its link number modulo the new width.
  task automatic test_marker_lane();
    int conns[$] = '{450, 451};
    int steps[3] = '{1, 2, 0};
    start(12);
    foreach (conns[i]) env.connect(0, conns[i], 1, conns[i] + 1000, 1);
    for (int n = 0; n < 2; n++) qh_tb_lane_pkg::group_of(n).check_marker_lanes = 1;
    lane_traffic(conns, 2, 1, 5000);
    env.wait_done(400000);
    foreach (steps[i]) begin
      $display("cycle %0d: LINK_MODE %h", cycle, 32'hF0 | 32'(steps[i]));
      set_grouping(steps[i]);
    end
    lane_traffic(conns, 2, 1, 5000);
    env.wait_done(400000);
    for (int n = 0; n < 2; n++) begin
      qh_tb_lane_pkg::qh_lane_group g;
      g = qh_tb_lane_pkg::group_of(n);
      $display("node %0d: lane field checked on %0d markers", n, g.marker_lanes_checked);
      if (g.marker_lanes_checked != 4 * $size(steps))
        sb.error($sformatf("node %0d: %0d markers checked, expected %0d", n,
                           g.marker_lanes_checked, 4 * $size(steps)));
    end
  endtask

  // Writes with and without notification both ways. Every acknowledgment without nak must carry
  // zero in aux bits 27:0, whatever NAKs the loss knobs bring about.
  task automatic test_ack_aux();
    int a[$];
    int b[$];
    fabric.check_ack_aux = 1;
    start(12);
    notify_pct = 25;
    pairs(6, a, b, 1);
    streams(a, b, 4, 300, 16384);
    env.wait_done(2000000);
    $display("%0d acknowledgments without nak checked, %0d with aux bits 27:0 set, %0d NAKs",
             fabric.acks_checked, fabric.acks_bad_aux, fabric.nak_from[0] + fabric.nak_from[1]);
    if (fabric.acks_checked == 0) sb.error("no acknowledgment reached the fabric");
    if (fabric.acks_bad_aux != 0)
      sb.error($sformatf("%0d of %0d acknowledgments without nak have aux bits 27:0 set",
                         fabric.acks_bad_aux, fabric.acks_checked));
  endtask

  // The descriptor read of a write on a fresh connection answered SLVERR once, then that of a
  // write on another connection answered DECERR once. Each must complete with status 5 and the
  // opcode, wr_id and length of its WQE, which the completion's own WQE read returns.
  task automatic test_desc_read_error();
    bit [1:0] answers[2] = '{AXI_SLVERR, AXI_DECERR};
    bit [31:0] errors_before;
    bit [31:0] errors_after;
    start(12);
    // The error responses are counted in AXI_RD_ERROR, which compare_stats takes as zero
    check_stats = 0;
    env.connect(0, 60, 1, 160);
    for (int i = 0; i < $size(answers); i++) env.connect(0, 61 + i, 1, 161 + i);
    env.post_std(0, 60, 3000);
    env.wait_done(200000);
    read_stat(0, EV_AXI_RD_ERROR, errors_before);

    foreach (answers[i]) begin
      qh_conn_state c;
      longint unsigned loff;
      longint unsigned roff;
      int length;
      c = model.nodes[0].conns[61+i];
      length = $urandom_range(6000, 1);
      knobs.rd_once_line[0] = c.sq_base + longint'(c.posted % (1 << c.sq_log2)) * 64;
      knobs.rd_once_resp[0] = answers[i];
      loff = $urandom_range(int'(env.src_region[0].length) - length - 128, 0);
      roff = env.alloc_dst(1, length);
      env.post(0, 61 + i, WQE_WRITE, length, loff, roff, env.src_region[0].key(),
               env.dst_region[1].key(), 1, CQE_HOST_ERROR);
      env.post_std(0, 60, $urandom_range(5000, 1));
      env.wait_done(200000);
      if (knobs.rd_once_line[0] != 0) begin
        sb.error($sformatf("test setup: no read of the descriptor of conn %0d", 61 + i));
        knobs.rd_once_line[0] = 0;
      end
    end

    read_stat(0, EV_AXI_RD_ERROR, errors_after);
    $display("node 0: AXI_RD_ERROR went up by %0d", errors_after - errors_before);
    if (errors_after - errors_before != 32'($size(answers)))
      sb.error($sformatf("node 0: AXI_RD_ERROR went up by %0d, expected %0d",
                         errors_after - errors_before, $size(answers)));
  endtask
