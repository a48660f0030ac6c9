// Send scheduler probe, bound into every node of the top-level testbench
package qh_tb_sq_pkg;
  // Descriptor reads of qh_sq, keyed by node and address bits 47:16 (one send queue each)
  int unsigned descriptor_reads[longint];

  // Holds at qh_sq of one watched set of connections on one node
  int watch_node = -1;
  bit watch[int];
  bit held[int];
  int unsigned held_count;
  longint unsigned all_held_cycles;

  function automatic longint read_key(int node, longint unsigned addr);
    return (longint'(node) << 32) | longint'(addr >> 16);
  endfunction

  function automatic void watch_set(int node, int conns[$]);
    watch_node = node;
    watch.delete();
    held.delete();
    held_count = 0;
    all_held_cycles = 0;
    foreach (conns[i]) watch[conns[i]] = 1;
  endfunction
endpackage

module qh_tb_sq_probe
  import qh_pkg::*;
  import qh_tb_sq_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,

    input logic              sq_ar,
    input logic [AXI_AW-1:0] sq_ar_addr,

    input logic              block_valid,
    input logic [CONN_W-1:0] block_conn,
    input logic              unblock_valid,
    input logic [CONN_W-1:0] unblock_conn
);

  always @(posedge clk) begin
    longint key;
    if (sq_ar) begin
      key = read_key(NODE, longint'(sq_ar_addr));
      if (descriptor_reads.exists(key)) descriptor_reads[key]++;
      else descriptor_reads[key] = 1;
    end

    if (NODE == watch_node) begin
      if (watch.size() != 0 && held_count == watch.size()) all_held_cycles++;
      if (block_valid && watch.exists(int'(block_conn)) && !held.exists(int'(block_conn))) begin
        held[int'(block_conn)] = 1;
        held_count++;
      end
      if (unblock_valid && held.exists(int'(unblock_conn))) begin
        held.delete(int'(unblock_conn));
        held_count--;
      end
    end
  end

endmodule

bind qh_tb_node qh_tb_sq_probe #(
    .NODE(NODE)
) u_sq_probe (
    .clk          (clk),
    .sq_ar        (u_dut.rd_sq.ar_valid && u_dut.rd_sq.ar_ready),
    .sq_ar_addr   (u_dut.rd_sq.ar_addr),
    .block_valid  (u_dut.sq_rel.block_valid),
    .block_conn   (u_dut.sq_rel.block_conn),
    .unblock_valid(u_dut.sq_rel.unblock_valid),
    .unblock_conn (u_dut.sq_rel.unblock_conn)
);
