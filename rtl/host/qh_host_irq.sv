// Interrupt writer: one 4-byte AXI write per interrupt, from qh_cq or from the error status
module qh_host_irq
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              error_request,
    input logic [AXI_AW-1:0] error_addr,
    input logic [      31:0] error_data,

    qh_irq_if.host      irq,
    qh_axi_wr_if.client wr
);

  logic error_pending;
  logic aw_pending;
  logic w_pending;
  logic slot_free;
  logic load_error;
  logic load_irq;
  logic [AXI_AW-1:2] addr;
  logic [31:0] data;

  assign slot_free  = !aw_pending && !w_pending;
  assign load_error = slot_free && error_pending;
  assign load_irq   = slot_free && !error_pending && irq.valid;
  assign irq.ready  = slot_free && !error_pending;

  // Error requests that arrive while one waits merge into it
  always_ff @(posedge clk) begin
    if (!rst_n) error_pending <= 1'b0;
    else if (error_request) error_pending <= 1'b1;
    else if (load_error) error_pending <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending  <= 1'b0;
    end else if (load_error || load_irq) begin
      aw_pending <= 1'b1;
      w_pending  <= 1'b1;
    end else begin
      if (wr.aw_ready) aw_pending <= 1'b0;
      if (wr.w_ready) w_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_error) begin
      addr <= error_addr[AXI_AW-1:2];
      data <= error_data;
    end else if (load_irq) begin
      addr <= irq.addr[AXI_AW-1:2];
      data <= irq.data;
    end
  end

  // The low two address bits are ignored
  logic unused_byte_offsets;
  assign unused_byte_offsets = ^{error_addr[1:0], irq.addr[1:0]};

  // One beat, the word placed in its lane of the 64-byte line
  assign wr.aw_valid = aw_pending;
  assign wr.aw_addr = {addr[AXI_AW-1:6], 6'd0};
  assign wr.aw_len = '0;
  assign wr.aw_tag = '0;
  assign wr.w_valid = w_pending;
  assign wr.w_data = AXI_DW'(data) << (32 * addr[5:2]);
  assign wr.w_strb = AXI_SW'(4'hF) << (4 * addr[5:2]);
  assign wr.w_last = 1'b1;

endmodule
