// Received data flits as qh_link writes them into its buffers, watched by qh_rx
interface qh_rxstream_if;
  import qh_pkg::*;

  logic [N_LINKS-1:0]                   valid;
  logic [N_LINKS-1:0][FLIT_W-1:0]       data;
  logic [N_LINKS-1:0]                   sop;
  logic [N_LINKS-1:0]                   eop;
  logic [N_LINKS-1:0]                   vc;
  logic [N_LINKS-1:0][RXBUF_ADDR_W-1:0] addr;
  logic [N_LINKS-1:0][1:0]              width_log2;

  // Pulse after a change of the receive grouping, later than every flit of the old grouping
  logic                                 regroup;

  modport link(output valid, data, sop, eop, vc, addr, width_log2, regroup);
  modport rx(input valid, data, sop, eop, vc, addr, width_log2, regroup);
endinterface
