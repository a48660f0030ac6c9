// Link-layer partner on one link of one node, and its port on the fabric switch.
// It keeps its own flit credits in both directions, so every data flit the design sends is
// checked against the credit it was given, and every frame is checked against zlib's CRC.
module qh_tb_link_port
  import qh_pkg::*;
  import qh_model_pkg::*;
  import qh_tb_pkg::*;
#(
    parameter int NODE = 0,
    parameter int LINK = 0
) (
    input logic clk,
    input logic dut_rst_n,

    input  logic              tx_valid,
    output logic              tx_ready,
    input  logic [FLIT_W-1:0] tx_data,
    input  logic              tx_sop,
    input  logic              tx_eop,
    input  logic              tx_vc,
    input  logic              tx_ctrl,

    output logic              rx_valid,
    output logic [FLIT_W-1:0] rx_data,
    output logic              rx_sop,
    output logic              rx_eop,
    output logic              rx_vc,
    output logic              rx_ctrl
);

  typedef struct {
    longint unsigned due;
    int vc;
    int flits;
    int epoch;
  } free_t;

  // Receive side, from the design
  bit [CREDIT_W-1:0] in_count[N_VCS];
  bit [CREDIT_W-1:0] in_announced[N_VCS];
  bit [CREDIT_W-1:0] in_driven[N_VCS];
  bit in_announced_valid;
  bit in_driven_valid;
  bit [CREDIT_W-1:0] in_recv[N_VCS];
  bit [FLIT_W-1:0] in_frame[$];
  bit in_open;
  int in_vc;
  int epoch;
  free_t free_q[$];
  longint unsigned last_credit;
  bit need_init_ack;
  bit need_credit;
  int inits;

  // Transmit side, towards the design
  bit [CREDIT_W-1:0] out_sent[N_VCS];
  bit [CREDIT_W-1:0] dut_count[N_VCS];
  bit dut_valid;
  qh_frame cur;
  int cur_pos;
  bit prev_rst_n;
  bit force_flit;

  function automatic bit [FLIT_W-1:0] ctrl_flit(qh_ctrl_e kind);
    qh_ctrl_flit_t c;
    c = '0;
    c.kind = kind;
    c.credit_req = in_count[VC_REQ];
    c.credit_rsp = in_count[VC_RSP];
    return FLIT_W'(c);
  endfunction

  function automatic void restart();
    if (in_open) in_frame.delete();
    in_open = 0;
    epoch++;
    for (int v = 0; v < N_VCS; v++) begin
      in_count[v] = CREDIT_W'(RXBUF_FLITS);
      in_recv[v] = '0;
      out_sent[v] = '0;
    end
    in_announced_valid = 0;
    in_driven_valid = 0;
    dut_valid = 0;
    if (cur != null && cur_pos != 0) cur = null;
    need_init_ack = 1;
    need_credit = 1;
    inits++;
  endfunction

  function automatic void frame_done();
    qh_hdr_t hdr;
    int n;
    int unsigned crc;
    int dst;
    bit data_frame;
    bit [FLIT_W-1:0] flit;
    free_t f;
    n = in_frame.size();
    f.due = cycle + $urandom_range(knobs.free_hold_max, 0);
    f.vc = in_vc;
    f.flits = n;
    f.epoch = epoch;
    free_q.push_back(f);
    fabric.frames++;
    fabric.link_flits[NODE][LINK] += n;
    if (n < HDR_FLITS + 1) begin
      sb.error($sformatf("node %0d link %0d: frame of %0d flits", NODE, LINK, n));
      return;
    end
    hdr = qh_hdr_t'({in_frame[1], in_frame[0]});
    crc = 0;
    for (int i = 0; i < n - 1; i++) begin
      flit = in_frame[i];
      if (i == 0) flit[HDR_CMARK_BIT] = 1'b0;
      crc = qh_crc32_flit(crc, flit, 16);
    end
    if (in_frame[n-1] != FLIT_W'(crc)) begin
      sb.error($sformatf("node %0d link %0d: trailer %h, zlib CRC %h (opcode %h psn %h)", NODE,
                         LINK, in_frame[n-1], crc, hdr.opcode, hdr.psn));
      fabric.bad_frames++;
    end
    if (n != int'(frame_flits(hdr.len, 2'd0))) begin
      sb.error($sformatf("node %0d link %0d: %0d flits for payload %0d", NODE, LINK, n, hdr.len));
      fabric.bad_frames++;
    end
    for (int b = int'(hdr.len); b < (n - HDR_FLITS - 1) * FLIT_BYTES; b++) begin
      if (in_frame[HDR_FLITS+b/16][(b%16)*8+:8] != 8'h00) begin
        sb.error($sformatf("node %0d link %0d: pad byte %0d not zero", NODE, LINK, b));
        break;
      end
    end
    data_frame = hdr.opcode != OP_ACK;
    if ((hdr.opcode == OP_ACK || hdr.opcode == OP_READ_RESP || hdr.opcode == OP_ATOMIC_RESP) !=
        (in_vc == VC_RSP))
      sb.error($sformatf("node %0d link %0d: opcode %h on vc %0d", NODE, LINK, hdr.opcode, in_vc));
    if (int'(hdr.src_node) != node_id_of(NODE))
      sb.error($sformatf("node %0d link %0d: src_node %h", NODE, LINK, hdr.src_node));
    if (data_frame && int'(hdr.path) != LINK)
      sb.error($sformatf("node %0d link %0d: path field %0d", NODE, LINK, hdr.path));
    if (data_frame) begin
      fabric.data_from[NODE]++;
      fabric.data_frames++;
      fabric.payload_bytes[NODE] += hdr.len;
      if (hdr.flags.retrans) fabric.retrans_frames++;
    end else begin
      fabric.ack_from[NODE]++;
      fabric.ack_frames++;
    end
    dst = model.node_of_id(int'(hdr.dst_node));
    if (dst < 0 || dst == NODE) begin
      sb.error($sformatf("node %0d link %0d: frame for node %h", NODE, LINK, hdr.dst_node));
      return;
    end
    fabric.forward(knobs, NODE, LINK, dst, in_vc, in_frame, data_frame);
  endfunction

  function automatic void take_tx_flit();
    if (tx_ctrl) begin
      qh_ctrl_flit_t c;
      c = qh_ctrl_flit_t'(tx_data);
      if (tx_sop || tx_eop || tx_vc)
        sb.error($sformatf("node %0d link %0d: control flit with sop, eop or vc set", NODE, LINK));
      case (c.kind)
        CTRL_IDLE: ;
        CTRL_CREDIT: begin
          dut_count[VC_REQ] = c.credit_req;
          dut_count[VC_RSP] = c.credit_rsp;
          dut_valid = 1;
          for (int v = 0; v < N_VCS; v++)
            if (CREDIT_W'(dut_count[v] - out_sent[v]) > RXBUF_FLITS)
              sb.error($sformatf("node %0d link %0d: credit count %0d grants %0d flits on vc %0d",
                                 NODE, LINK, dut_count[v], CREDIT_W'(dut_count[v] - out_sent[v]),
                                 v));
        end
        CTRL_INIT: restart();
        default:
        sb.error($sformatf("node %0d link %0d: unexpected control flit kind %0d", NODE, LINK,
                           c.kind));
      endcase
      return;
    end

    // Data flit: it must have had a credit we announced
    if (!in_announced_valid || in_announced[tx_vc] == in_recv[tx_vc])
      sb.error($sformatf("node %0d link %0d: data flit on vc %0d without credit", NODE, LINK,
                         tx_vc));
    in_recv[tx_vc]++;
    if (tx_sop) begin
      if (in_open) sb.error($sformatf("node %0d link %0d: sop inside a frame", NODE, LINK));
      in_frame.delete();
      in_open = 1;
      in_vc = int'(tx_vc);
    end else if (!in_open) begin
      sb.error($sformatf("node %0d link %0d: data flit outside a frame", NODE, LINK));
      return;
    end else if (int'(tx_vc) != in_vc)
      sb.error($sformatf("node %0d link %0d: vc changed inside a frame", NODE, LINK));
    in_frame.push_back(tx_data);
    if (in_frame.size() > MAX_FRAME_FLITS) begin
      sb.error($sformatf("node %0d link %0d: frame longer than %0d flits", NODE, LINK,
                         MAX_FRAME_FLITS));
      in_open = 0;
      in_frame.delete();
      return;
    end
    if (tx_eop) begin
      in_open = 0;
      frame_done();
      in_frame.delete();
    end
  endfunction

  function automatic bit out_credit(int vc);
    return dut_valid && dut_count[vc] != out_sent[vc];
  endfunction

  initial begin
    make_globals();
    tx_ready = 0;
    rx_valid = 0;
    rx_data = '0;
    rx_sop = 0;
    rx_eop = 0;
    rx_vc = 0;
    rx_ctrl = 0;
    for (int v = 0; v < N_VCS; v++) in_count[v] = CREDIT_W'(RXBUF_FLITS);
  end

  always @(posedge clk) begin
    bit sent;

    // Flit from the design, checked against what it had seen of our credit
    if (tx_valid && tx_ready) take_tx_flit();
    in_announced = in_driven;
    in_announced_valid = in_driven_valid;

    // Buffer space freed after the switch took the frame
    while (free_q.size() != 0 && free_q[0].due <= cycle) begin
      free_t f;
      f = free_q.pop_front();
      if (f.epoch == epoch) in_count[f.vc] += CREDIT_W'(f.flits);
    end

    if (dut_rst_n && !prev_rst_n && knobs.flit_after_reset) force_flit = 1;
    prev_rst_n = dut_rst_n;

    // Next flit towards the design
    sent = 0;
    if (need_init_ack) begin
      rx_data <= ctrl_flit(CTRL_INIT_ACK);
      need_init_ack = 0;
      sent = 1;
    end else if (need_credit || (in_count != in_driven && cycle - last_credit >= knobs.credit_gap) ||
                 cycle - last_credit >= 200 || (force_flit && cur == null)) begin
      rx_data <= ctrl_flit(CTRL_CREDIT);
      in_driven = in_count;
      in_driven_valid = 1;
      last_credit = cycle;
      need_credit = 0;
      sent = 1;
    end
    if (sent) begin
      rx_valid <= 1;
      rx_ctrl <= 1;
      rx_sop <= 0;
      rx_eop <= 0;
      rx_vc <= 0;
      force_flit = 0;
    end else begin
      if (cur == null) begin
        int best;
        best = -1;
        for (int v = 0; v < N_VCS; v++) begin
          int p;
          p = fabric.port(NODE, LINK, v);
          if (fabric.port_q[p].size() == 0 || fabric.port_q[p][0].due > cycle || !out_credit(v))
            continue;
          if (best < 0 || fabric.port_q[p][0].due < fabric.port_q[fabric.port(NODE, LINK, best)][0].due)
            best = v;
        end
        if (best >= 0) begin
          cur = fabric.port_q[fabric.port(NODE, LINK, best)].pop_front();
          cur_pos = 0;
        end
      end
      if (cur != null && out_credit(cur.vc) &&
          (force_flit || !($urandom_range(99, 0) < knobs.rx_bubble_pct))) begin
        rx_valid <= 1;
        rx_ctrl <= 0;
        rx_data <= cur.flit[cur_pos];
        rx_sop <= cur_pos == 0;
        rx_eop <= cur_pos == cur.flit.size() - 1;
        rx_vc <= cur.vc[0];
        out_sent[cur.vc]++;
        cur_pos++;
        if (cur_pos == cur.flit.size()) cur = null;
        force_flit = 0;
      end else rx_valid <= 0;
    end

    tx_ready <= !($urandom_range(99, 0) < knobs.tx_stall_pct);
  end

endmodule
