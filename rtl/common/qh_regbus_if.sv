// Register accesses that qh_host forwards to a unit owning registers (qh_cq, qh_place)
interface qh_regbus_if;
  import qh_pkg::*;

  // One access a cycle, never refused; read data is returned the next cycle
  logic               wr_valid;
  logic               rd_valid;
  logic [AXIL_AW-1:0] addr;
  logic [31:0]        wdata;
  logic [31:0]        rdata;

  modport host(output wr_valid, rd_valid, addr, wdata, input rdata);
  modport unit(input wr_valid, rd_valid, addr, wdata, output rdata);
endinterface
