// Register slice with a skid entry, so that in_ready comes from a flop. out_valid is gated by
// rst_n itself so that it is already low in the first cycle of a reset.
module qh_axi_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic held_valid;
  logic skid_valid;
  logic [WIDTH-1:0] skid_data;

  assign in_ready  = !skid_valid;
  assign out_valid = held_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (!held_valid || out_ready) begin
      held_valid <= skid_valid || in_valid;
      skid_valid <= 1'b0;
    end else if (in_valid && in_ready) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!held_valid || out_ready) begin
      if (skid_valid) out_data <= skid_data;
      else if (in_valid) out_data <= in_data;
    end else if (in_valid && in_ready) begin
      skid_data <= in_data;
    end
  end

endmodule
