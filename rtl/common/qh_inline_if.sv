// Inline window reads by qh_tx from qh_host
interface qh_inline_if;
  import qh_pkg::*;

  // Read: the whole 64-byte window arrives one cycle after rd_valid
  logic                      rd_valid;
  logic [INLINE_W-1:0]       rd_window;
  logic [INLINE_BYTES*8-1:0] rd_data;

  // The window may be written again by software after release
  logic                      release_valid;
  logic [INLINE_W-1:0]       release_window;

  // Release by qh_sq of a window whose doorbell did not take the fast path
  logic                      drop_valid;
  logic [INLINE_W-1:0]       drop_window;

  modport host(input rd_valid, rd_window, release_valid, release_window, drop_valid, drop_window,
               output rd_data);
  modport tx(output rd_valid, rd_window, release_valid, release_window, input rd_data);
  modport sq(output drop_valid, drop_window);
endinterface
