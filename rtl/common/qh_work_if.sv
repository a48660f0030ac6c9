// Work items from qh_sq to qh_tx, each holding one long pin that qh_tx releases
interface qh_work_if;
  import qh_pkg::*;

  logic     valid;
  logic     ready;
  qh_work_t item;

  modport sq(output valid, item, input ready);
  modport tx(input valid, item, output ready);
  modport monitor(input valid, item, ready);
endinterface
