// Receive buffer reads and frees by qh_place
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

  modport place(output rd_valid, rd_buf, rd_addr, free_valid, free_buf, free_flits, input rd_data);
  modport link(input rd_valid, rd_buf, rd_addr, free_valid, free_buf, free_flits, output rd_data);
endinterface
