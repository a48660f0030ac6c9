// Behavioural model of fakeregfile_32x46 for the wrapper check
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];
  logic read_q;

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // The macro gives no hold. Its garbage here is the word read, inverted after the first cycle
  // without a read and kept so, because a toggle would give the word back every second cycle.
  always_ff @(posedge rclk) begin
    read_q <= ren_in;
    if (ren_in) rdata_out <= mem[raddr_in];
    else if (read_q) rdata_out <= ~rdata_out;
  end

endmodule
