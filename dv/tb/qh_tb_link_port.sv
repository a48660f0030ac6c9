// Fabric switch port on one link of one node, standing in for the link partner. The four ports of
// a node share one group object, because a striped path spreads each frame over several of them.
// The group keeps its own flit credits in both directions, so every data flit the design sends is
// checked against the credit it was given, and every frame is checked against zlib's CRC.
module qh_tb_link_port
  import qh_pkg::*;
  import qh_tb_pkg::*;
  import qh_tb_lane_pkg::*;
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

  qh_lane_group group;

  initial begin
    make_globals();
    if (NODE < active_nodes()) group = group_of(NODE);
    tx_ready = 0;
    rx_valid = 0;
    rx_data = '0;
    rx_sop = 0;
    rx_eop = 0;
    rx_vc = 0;
    rx_ctrl = 0;
  end

  always @(posedge clk) begin
    if (group != null) begin
      group.cap_valid[LINK] = tx_valid && tx_ready;
      group.cap[LINK].data = tx_data;
      group.cap[LINK].sop = tx_sop;
      group.cap[LINK].eop = tx_eop;
      group.cap[LINK].vc = tx_vc;
      group.cap[LINK].ctrl = tx_ctrl;
      if (LINK == 0) group.rst_n = dut_rst_n;

      rx_valid <= group.out_valid[LINK];
      rx_data <= group.out[LINK].data;
      rx_sop <= group.out[LINK].sop;
      rx_eop <= group.out[LINK].eop;
      rx_vc <= group.out[LINK].vc;
      rx_ctrl <= group.out[LINK].ctrl;
      tx_ready <= !($urandom_range(99, 0) < knobs.tx_stall_pct);
    end
  end

  if (LINK == 0) begin : g_step
    always @(negedge clk) if (group != null) group.step();
  end

endmodule
