// Interrupt writes for the interrupt writer in qh_host
interface qh_irq_if;
  import qh_pkg::*;

  logic              valid;
  logic              ready;
  logic [AXI_AW-1:0] addr;
  logic [31:0]       data;

  modport source(output valid, addr, data, input ready);
  modport host(input valid, addr, data, output ready);
endinterface
