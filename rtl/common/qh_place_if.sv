// Placement and free commands from qh_rx to qh_place, in frame order per buffer
interface qh_place_if;
  import qh_pkg::*;

  logic          valid;
  logic          ready;
  qh_place_cmd_t cmd;

  modport rx(output valid, cmd, input ready);
  modport place(input valid, cmd, output ready);
endinterface
