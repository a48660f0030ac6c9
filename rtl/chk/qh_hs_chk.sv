// Valid/ready rule for one channel: once raised, valid and its payload hold until ready
module qh_hs_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

endmodule
