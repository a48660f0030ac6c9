// AXI4-Lite master side of the host driver
interface qh_tb_axil_if
  import qh_pkg::*;
(
    input logic clk
);
  logic [AXIL_AW-1:0] awaddr;
  logic               awvalid;
  logic               awready;
  logic [       31:0] wdata;
  logic [        3:0] wstrb;
  logic               wvalid;
  logic               wready;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;
  logic [AXIL_AW-1:0] araddr;
  logic               arvalid;
  logic               arready;
  logic [       31:0] rdata;
  logic [        1:0] rresp;
  logic               rvalid;
  logic               rready;
  logic               rst_n;

  modport master(
      input clk, awready, wready, bresp, bvalid, arready, rdata, rresp, rvalid, rst_n,
      output awaddr, awvalid, wdata, wstrb, wvalid, bready, araddr, arvalid, rready
  );
endinterface
