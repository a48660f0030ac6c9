  // Inline sends on a cached context, measured from the W handshake of INLINE_DB to the first flit
  // on a link. The probe's copy of each frame is checked against the posted send and the bytes
  // written into the window.
  localparam int INLINE_LATENCY_TARGET = 30;

  function automatic void check_fast_frame(qh_tb_inline_pkg::qh_inline_sample_t s, int conn,
                                             int peer_conn, bit [PSN_W-1:0] psn, int length,
                                             bit [7:0] data[]);
    qh_hdr_t hdr;
    int latency;
    latency = int'(s.first_flit - s.doorbell);
    hdr = qh_hdr_t'({s.flits[1], s.flits[0]});
    $display("inline send: %0d bytes, %0d cycles from the INLINE_DB W handshake to the first flit",
             length, latency);
    if (latency > INLINE_LATENCY_TARGET)
      sb.error($sformatf("inline send of %0d bytes took %0d cycles, target %0d", length, latency,
                         INLINE_LATENCY_TARGET));
    if (hdr.opcode != OP_SEND || !hdr.flags.first || !hdr.flags.last || hdr.flags.retrans ||
        hdr.src_conn != CONN_W'(conn) || hdr.dst_conn != CONN_W'(peer_conn) || hdr.psn != psn ||
        hdr.len != PLEN_W'(length))
      sb.error($sformatf("inline send header: opcode %h flags %b conn %0d->%0d psn %h len %0d",
                         hdr.opcode, hdr.flags, hdr.src_conn, hdr.dst_conn, hdr.psn, hdr.len));
    for (int b = 0; b < length; b++) begin
      if (s.flits[HDR_FLITS+b/16][(b%16)*8+:8] != data[b]) begin
        sb.error($sformatf("inline send payload byte %0d is %h, window held %h", b,
                           s.flits[HDR_FLITS+b/16][(b%16)*8+:8], data[b]));
        break;
      end
    end
  endfunction

  // One connection per window, each cached by a completed write, then one inline send on each.
  // The sends are registered with the model, so their receive entries are checked too, and the
  // second write on the first connection is a plain doorbell of 64 bytes read from host memory.
  task automatic test_inline_fast_path();
    int lengths[$];
    start(12);
    inline_start();
    for (int k = 0; k < N_INLINE; k++) begin
      env.connect(0, 20 + k, 1, 300 + k, 0, k % N_PATHS);
      set_rring(1, 300 + k, 0);
    end
    for (int k = 0; k < N_INLINE; k++) env.post_std(0, 20 + k, 64);
    env.wait_done(200000);
    env.post_std(0, 20, 64);
    env.wait_done(100000);
    env.cycles(200);

    lengths = '{1, 64, 17, 32, 48, 5, 63, 16};
    foreach (lengths[k]) begin
      int latency;
      int psn;
      bit [7:0] sent[];
      int seen_samples;
      seen_samples = qh_tb_inline_pkg::samples.size();
      psn = int'(next_psn_of(0, 20 + k));
      inline_one(0, 20 + k, k, lengths[k], latency);

      // inline_one draws the window bytes itself, and its expectation holds them
      sent = new[lengths[k]];
      foreach (sent[b]) sent[b] = inline_exp[inline_key(0, 20 + k)][psn].data[b];

      // The probe closes its sample at the frame's last flit, after the first one was seen
      for (int i = 0; i < 400 && qh_tb_inline_pkg::samples.size() == seen_samples; i++)
        env.cycles(1);
      if (latency > INLINE_LATENCY_TARGET)
        sb.error($sformatf("inline send of %0d bytes took %0d cycles on the links, target %0d",
                           lengths[k], latency, INLINE_LATENCY_TARGET));
      if (qh_tb_inline_pkg::samples.size() != seen_samples)
        check_fast_frame(qh_tb_inline_pkg::samples[$], 20 + k, 300 + k, PSN_W'(psn),
                         lengths[k], sent);
      else sb.error($sformatf("inline send on window %0d: the probe saw no frame", k));
      env.cycles(20);
    end
    wait_sends(400000);
    inline_final();
    inline_stats(0);
  endtask
