// Doorbells from qh_host to qh_sq
interface qh_db_if;
  import qh_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CONN_W-1:0]    conn;
  logic [WQE_IDX_W-1:0] pi;
  logic                 is_inline;
  logic [INLINE_W-1:0]  window;
  logic [6:0]           inline_len;
  logic [31:0]          inline_imm;

  modport host(output valid, conn, pi, is_inline, window, inline_len, inline_imm, input ready);
  modport sq(input valid, conn, pi, is_inline, window, inline_len, inline_imm, output ready);
endinterface
