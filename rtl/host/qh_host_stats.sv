// Statistics counters, one 32-bit wrapping counter per event
module qh_host_stats
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input qh_events_t events,
    input logic       clear,

    input  logic [$clog2(N_EVENTS)-1:0] rd_index,
    output logic [                31:0] rd_data
);

  logic [31:0] counter[N_EVENTS];

  // A clear in the same cycle as an event wins
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned i = 0; i < N_EVENTS; i++) counter[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < N_EVENTS; i++) begin
        if (events[i]) counter[i] <= counter[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_data <= counter[rd_index];
  end

endmodule
