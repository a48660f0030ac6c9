// Receive buffer reads and frees by qh_place, and header read-backs by qh_rx
interface qh_rxbuf_if;
  import qh_pkg::*;

  // Read four flits from addr on; data returns RXBUF_RD_LAT cycles later, flit 0 in bits 127:0
  logic                     rd_valid;
  logic [RXBUF_ID_W-1:0]    rd_buf;
  logic [RXBUF_ADDR_W-1:0]  rd_addr;
  logic [4*FLIT_W-1:0]      rd_data;

  // Free flits from the head of a buffer, in order; qh_link returns them as credit
  logic                     free_valid;
  logic [RXBUF_ID_W-1:0]    free_buf;
  logic [FRAME_FLITS_W-1:0] free_flits;

  // Header read-back by qh_rx, issued by qh_place in a cycle it does not read
  logic                     fetch_valid;
  logic                     fetch_ready;
  logic [RXBUF_ID_W-1:0]    fetch_buf;
  logic [RXBUF_ADDR_W-1:0]  fetch_addr;

  modport place(output rd_valid, rd_buf, rd_addr, free_valid, free_buf, free_flits, fetch_ready,
                input rd_data, fetch_valid, fetch_buf, fetch_addr);
  modport rx(output fetch_valid, fetch_buf, fetch_addr, input fetch_ready, rd_data);
  modport link(input rd_valid, rd_buf, rd_addr, free_valid, free_buf, free_flits, output rd_data);
endinterface
