// Tests of four instances, sends into receive rings and the rogue peer

  // The ordered pairs of instances that a test's messages joined, with payload placed
  task automatic check_pairs_placed(int nodes);
    longint unsigned placed[MAX_NODES][MAX_NODES];
    foreach (model.msgs[i]) begin
      qh_msg m;
      m = model.msgs[i];
      placed[m.src][m.dst] += m.bytes_landed;
    end
    for (int s = 0; s < nodes; s++)
      for (int d = 0; d < nodes; d++) begin
        if (s == d) continue;
        $display("node %0d to node %0d: %0d bytes placed", s, d, placed[s][d]);
        if (placed[s][d] == 0)
          sb.error($sformatf("node %0d placed nothing of node %0d's writes", d, s));
      end
  endtask

  // Connection numbers not yet used on a node
  function automatic int free_conn(ref bit used[MAX_NODES][int], input int n);
    int conn;
    do conn = $urandom_range(65535, 0); while (used[n].exists(conn));
    used[n][conn] = 1;
    return conn;
  endfunction

  // Writes both ways on 16 connections joining every pair of four instances
  task automatic test_four_node();
    int node_a[$];
    int node_b[$];
    int conn_a[$];
    int conn_b[$];
    bit used[MAX_NODES][int];
    if (num_nodes != 4) begin
      sb.error($sformatf("four_node runs with +nodes=4, not with %0d instances", num_nodes));
      return;
    end
    start(12);
    notify_pct = 20;

    // Node i % 4 to the node 1, 2, 3 or 1 places after it, so every pair has a connection
    for (int i = 0; i < 16; i++) begin
      int a;
      int b;
      a = i % 4;
      b = (a + 1 + (i / 4) % 3) % 4;
      node_a.push_back(a);
      node_b.push_back(b);
      conn_a.push_back(free_conn(used, a));
      conn_b.push_back(free_conn(used, b));
      env.connect(a, conn_a[i], b, conn_b[i], 2);
    end

    fork
      begin
        foreach (conn_a[i]) begin
          automatic int k = i;
          fork
            stream(node_a[k], conn_a[k], 5, 300, 32768);
            stream(node_b[k], conn_b[k], 5, 300, 32768);
          join_none
        end
        wait fork;
      end
    join
    env.wait_done(3000000);
    check_pairs_placed(4);
  endtask
