// Received data flits as qh_link writes them into its lane buffers, watched by qh_rx. A path of
// W links shows up to W flits of one frame a cycle on its lanes, consecutive in frame order from
// the first valid lane.
interface qh_rxstream_if;
  import qh_pkg::*;

  logic [N_LINKS-1:0]                   valid;
  logic [N_LINKS-1:0][FLIT_W-1:0]       data;
  logic [N_LINKS-1:0]                   sop;
  logic [N_LINKS-1:0]                   eop;
  logic [N_LINKS-1:0]                   vc;
  // Frame address of the frame a start of frame opens
  logic [N_LINKS-1:0][RXBUF_ADDR_W-1:0] addr;
  logic [N_LINKS-1:0][1:0]              width_log2;

  // Frames open on the lane end here, after the flits of the same cycle
  logic [N_LINKS-1:0]                   cut;

  // Pulse after a change of the receive grouping, later than every flit of the old grouping
  logic                                 regroup;

  modport link(output valid, data, sop, eop, vc, addr, width_log2, cut, regroup);
  modport rx(input valid, data, sop, eop, vc, addr, width_log2, cut, regroup);
endinterface
