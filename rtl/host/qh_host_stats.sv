// Statistics counters, one 32-bit wrapping counter per event kind. Every source raises at most one
// event of a kind per cycle, and the per-link sources one per link, so we first count the raised
// events of each kind in one stage and add that count to the counter in the next. A clear also
// empties the count stage, so nothing raised before the clear lands after it.
module qh_host_stats
  import qh_pkg::*;
#(
    parameter int unsigned N_UNITS = N_EV_UNITS + 1,
    parameter int unsigned N_LINK_UNITS = N_EV_LINK_UNITS
) (
    input logic clk,
    input logic rst_n,

    input qh_events_t      [     N_UNITS-1:0] unit_events,
    input qh_link_events_t [N_LINK_UNITS-1:0] link_events,
    input logic                               clear,

    input  logic [$clog2(N_EVENTS)-1:0] rd_index,
    output logic [                31:0] rd_data
);

  localparam int unsigned N_RAISERS = N_UNITS + N_LINK_UNITS * N_LINKS;
  localparam int unsigned SUM_W = $clog2(N_RAISERS + 1);

  logic [SUM_W-1:0] raised[N_EVENTS];
  logic [SUM_W-1:0] raised_q[N_EVENTS];
  logic [31:0] counter[N_EVENTS];

  // Count per kind
  always_comb begin
    for (int unsigned e = 0; e < N_EVENTS; e++) begin
      raised[e] = '0;
      for (int unsigned u = 0; u < N_UNITS; u++) raised[e] += SUM_W'(unit_events[u][e]);
      for (int unsigned u = 0; u < N_LINK_UNITS; u++) begin
        for (int unsigned l = 0; l < N_LINKS; l++) raised[e] += SUM_W'(link_events[u][e][l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned e = 0; e < N_EVENTS; e++) raised_q[e] <= '0;
    end else begin
      for (int unsigned e = 0; e < N_EVENTS; e++) raised_q[e] <= raised[e];
    end
  end

  // Accumulate, a clear in the same cycle wins
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned e = 0; e < N_EVENTS; e++) counter[e] <= '0;
    end else begin
      for (int unsigned e = 0; e < N_EVENTS; e++) counter[e] <= counter[e] + 32'(raised_q[e]);
    end
  end

  always_ff @(posedge clk) begin
    rd_data <= counter[rd_index];
  end

endmodule
