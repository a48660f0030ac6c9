// Top-level testbench: NODES instances joined by the fabric model
module qh_tb_top
  import qh_pkg::*;
  import qh_model_pkg::*;
  import qh_tb_pkg::*;
#(
    parameter int NODES = MAX_NODES
);

  logic clk;
  logic [NODES-1:0] node_clk;
  int active;
  qh_tb_ctl_if ctl (.clk(clk));

  initial begin
    clk = 0;
    forever #1.25 clk = ~clk;
  end

  longint unsigned max_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) abandon($sformatf("test still running after %0d cycles", max_cycles));
  end

  initial begin
    ctl.por_n = 0;
    ctl.por_node_n = '1;
    ctl.rst_n = '0;
    register_ctl(ctl);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 6000000;
  end

  // Instances beyond +nodes (2 unless given) get no clock, so that they cost no simulation time
  initial active = active_nodes();

  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign node_clk[n] = clk & (n < active);

    qh_tb_node #(
        .NODE(n)
    ) u_node (
        .clk  (node_clk[n]),
        .rst_n(ctl.rst_n[n]),
        .por_n(ctl.por_n & ctl.por_node_n[n])
    );
  end

  initial begin
    qh_tb_tests_pkg::qh_tb_tests tests;
    @(posedge clk);
    tests = new();
    tests.run();
  end

endmodule
