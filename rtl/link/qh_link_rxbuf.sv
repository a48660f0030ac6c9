// Receive buffers: one per link and VC, each in four flit-interleaved banks
module qh_link_rxbuf
  import qh_pkg::*;
(
    input logic clk,

    // One write per link and cycle
    input logic [N_LINKS-1:0]                   wr_valid,
    input logic [N_LINKS-1:0]                   wr_vc,
    input logic [N_LINKS-1:0][RXBUF_ADDR_W-1:0] wr_addr,
    input logic [N_LINKS-1:0][      FLIT_W-1:0] wr_data,

    // Four consecutive flits from any address, two cycles later
    input  logic                    rd_valid,
    input  logic [  RXBUF_ID_W-1:0] rd_buf,
    input  logic [RXBUF_ADDR_W-1:0] rd_addr,
    output logic [    4*FLIT_W-1:0] rd_data
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned ROW_W = RXBUF_ADDR_W - BANK_W;
  localparam int unsigned ROWS = RXBUF_FLITS / BANKS;

  logic [N_RXBUF-1:0][BANKS-1:0][FLIT_W-1:0] bank_data;
  logic [BANKS-1:0] next_row;
  logic [RXBUF_ID_W-1:0] rd_buf_q;
  logic [BANK_W-1:0] rd_lane_q;

  // Banks below the start lane hold flits of the next row
  assign next_row = BANKS'((1 << rd_addr[BANK_W-1:0]) - 1);

  for (genvar b = 0; b < N_RXBUF; b++) begin : g_buf
    localparam int unsigned LINK = b / N_VCS;
    localparam int unsigned VC = b % N_VCS;

    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      logic wr_en;
      logic rd_en;
      logic [ROW_W-1:0] rd_row;

      assign wr_en = wr_valid[LINK] && (wr_vc[LINK] == 1'(VC)) &&
          (wr_addr[LINK][BANK_W-1:0] == BANK_W'(k));
      assign rd_en = rd_valid && (rd_buf == RXBUF_ID_W'(b));

      assign rd_row = rd_addr[RXBUF_ADDR_W-1:BANK_W] + ROW_W'(next_row[k]);

      qh_ram_1r1w #(
          .WIDTH(FLIT_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_row),
          .rd_data(bank_data[b][k]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr[LINK][RXBUF_ADDR_W-1:BANK_W]),
          .wr_data(wr_data[LINK])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_buf_q  <= rd_buf;
      rd_lane_q <= rd_addr[BANK_W-1:0];
    end
  end

  // Rotate so that the flit at the read address comes first
  always_ff @(posedge clk) begin
    for (int i = 0; i < BANKS; i++) begin
      rd_data[i*FLIT_W+:FLIT_W] <= bank_data[rd_buf_q][BANK_W'(rd_lane_q+BANK_W'(i))];
    end
  end

endmodule
