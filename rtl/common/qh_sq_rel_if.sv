// Connection blocking from qh_rel to qh_sq
interface qh_sq_rel_if;
  import qh_pkg::*;

  // Block: the connection leaves its list until an unblock for it
  logic              block_valid;
  logic [CONN_W-1:0] block_conn;
  logic              unblock_valid;
  logic [CONN_W-1:0] unblock_conn;

  // Error: the connection is stopped and its remaining work flushed
  logic              error_valid;
  logic [CONN_W-1:0] error_conn;

  modport rel(output block_valid, block_conn, unblock_valid, unblock_conn, error_valid, error_conn);
  modport sq(input block_valid, block_conn, unblock_valid, unblock_conn, error_valid, error_conn);
endinterface
