// Lane deskew and bundling markers. Every link pushes its data flits and markers into a small
// FIFO, and each path takes its flits back from its lanes in the order they were striped, lane 0
// first at every start of frame, so a late lane just holds the path until its flit arrives. A
// marker stops its lane, and once all four lanes show a marker they are dropped together and the
// grouping they carry takes effect.
module qh_link_deskew
  import qh_pkg::*;
#(
    parameter int unsigned DEPTH = 30
) (
    input logic clk,
    input logic rst_n,

    input logic [N_LINKS-1:0]             d_valid,
    input logic [N_LINKS-1:0][FLIT_W-1:0] d_data,
    input logic [N_LINKS-1:0]             d_sop,
    input logic [N_LINKS-1:0]             d_eop,
    input logic [N_LINKS-1:0]             d_vc,
    input logic [N_LINKS-1:0]             m_valid,
    input logic [N_LINKS-1:0][       1:0] m_mode,
    input logic [N_LINKS-1:0]             flush,
    input logic                           mode_reset,

    // One stream per path, on the index of its first lane
    output logic [N_LINKS-1:0]             out_valid,
    output logic [N_LINKS-1:0][FLIT_W-1:0] out_data,
    output logic [N_LINKS-1:0]             out_sop,
    output logic [N_LINKS-1:0]             out_eop,
    output logic [N_LINKS-1:0]             out_vc,
    output logic [N_LINKS-1:0][       1:0] out_width,

    output logic [        1:0] rx_mode,
    output logic [N_LINKS-1:0] overflow
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic              marker;
    logic [1:0]        mode;
    logic              sop;
    logic              eop;
    logic              vc;
    logic [FLIT_W-1:0] data;
  } entry_t;

  // Packed so that the lanes stay in flops, which keeps synthesis from inferring a memory
  entry_t [N_LINKS-1:0][DEPTH-1:0] mem;
  logic [N_LINKS-1:0][PTR_W-1:0] wr_ptr;
  logic [N_LINKS-1:0][PTR_W-1:0] rd_ptr;
  logic [N_LINKS-1:0][PTR_W-1:0] wr_at;
  logic [N_LINKS-1:0][CNT_W-1:0] count;
  entry_t [N_LINKS-1:0] head;
  logic [N_LINKS-1:0] push;
  logic [N_LINKS-1:0] pop;
  logic [N_LINKS-1:0] full;
  logic [N_LINKS-1:0] at_marker;

  // Lane FIFOs
  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      full[l] = (count[l] == CNT_W'(DEPTH));
      push[l] = (d_valid[l] || m_valid[l]) && (!full[l] || flush[l]);
      overflow[l] = (d_valid[l] || m_valid[l]) && full[l] && !flush[l];
      wr_at[l] = flush[l] ? '0 : wr_ptr[l];
      head[l] = mem[l][rd_ptr[l]];
      at_marker[l] = (count[l] != '0) && head[l].marker;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      if (push[l]) begin
        mem[l][wr_at[l]] <= entry_t'({
          m_valid[l], m_mode[l], d_sop[l], d_eop[l], d_vc[l], d_data[l]
        });
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      for (int l = 0; l < N_LINKS; l++) begin
        // The flit that arrives in the flush cycle is kept like those after it. Without skew it
        // is the first flit the peer sent after its restart, often the start of a frame.
        if (flush[l]) begin
          wr_ptr[l] <= PTR_W'(push[l]);
          rd_ptr[l] <= '0;
          count[l]  <= CNT_W'(push[l]);
        end else begin
          if (push[l]) wr_ptr[l] <= (wr_ptr[l] == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr[l] + 1'b1;
          if (pop[l]) rd_ptr[l] <= (rd_ptr[l] == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr[l] + 1'b1;
          count[l] <= count[l] + CNT_W'(push[l]) - CNT_W'(pop[l]);
        end
      end
    end
  end

  // Path serializers
  logic [1:0] mask;
  logic [N_LINKS-1:0][1:0] lane_ptr;
  logic [N_LINKS-1:0] take;
  logic [N_LINKS-1:0][1:0] take_lane;
  logic barrier;

  assign mask = 2'((1 << rx_mode) - 1);
  assign barrier = &at_marker;

  always_comb begin
    pop = '0;
    for (int l = 0; l < N_LINKS; l++) begin
      logic [1:0] lane;
      lane = 2'(l) + lane_ptr[l];
      take_lane[l] = lane;
      take[l] = ((2'(l) & mask) == '0) && (count[lane] != '0) && !head[lane].marker && !flush[lane];
      if (take[l]) pop[lane] = 1'b1;
    end
    if (barrier) pop = '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_ptr  <= '0;
      rx_mode   <= '0;
      out_valid <= '0;
    end else begin
      for (int l = 0; l < N_LINKS; l++) begin
        out_valid[l] <= take[l];
        if (take[l]) lane_ptr[l] <= head[take_lane[l]].eop ? '0 : (lane_ptr[l] + 1'b1) & mask;
      end
      if (mode_reset || (|flush)) begin
        lane_ptr <= '0;
      end
      if (mode_reset) begin
        rx_mode <= '0;
      end else if (barrier) begin
        rx_mode  <= head[0].mode;
        lane_ptr <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      out_data[l] <= head[take_lane[l]].data;
      out_sop[l] <= head[take_lane[l]].sop;
      out_eop[l] <= head[take_lane[l]].eop;
      out_vc[l] <= head[take_lane[l]].vc;
      out_width[l] <= rx_mode;
    end
  end

endmodule
