// Formal top of qh_resp. Every input of the responder is left undriven here and made a free
// input by setundef, and the environment is constrained in qh_resp_props.
module qh_resp_formal
  import qh_pkg::*;
(
    input logic    clk,
    input logic    rst_in,
    input qh_cfg_t cfg
);

  logic rst_n;
  logic booted = 1'b0;
  qh_events_t ev;

  always_ff @(posedge clk) booted <= 1'b1;
  assign rst_n = booted && rst_in;

  qh_resp_if req ();
  qh_rack_if rack ();
  qh_rstart_if rstart ();
  qh_rsp_tx_if tx ();
  qh_ctx_pin_if pin ();
  qh_ctx_fill_if fill ();
  qh_axi_rd_if rd ();
  qh_axi_wr_if wr ();

  qh_resp dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .req   (req),
      .rack  (rack),
      .rstart(rstart),
      .tx    (tx),
      .pin   (pin),
      .fill  (fill),
      .rd    (rd),
      .wr    (wr),
      .ev    (ev)
  );

endmodule
