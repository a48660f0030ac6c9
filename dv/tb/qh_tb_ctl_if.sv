// Clock and resets as seen by the tests
interface qh_tb_ctl_if (
    input logic clk
);
  logic       por_n;
  logic [3:0] rst_n;
  logic [3:0] por_node_n;
endinterface
