// Context cache with every port left free: a pinned entry is never taken as a victim
module qh_ctx_formal
  import qh_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input qh_cfg_t cfg
);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Interface signals that the cache reads stay undriven and become free inputs
  qh_ctx_lookup_if lk_sq ();
  qh_ctx_lookup_if lk_rx ();
  qh_ctx_pin_if pin_sq ();
  qh_ctx_pin_if pin_tx ();
  qh_ctx_pin_if pin_rx ();
  qh_ctx_pin_if pin_reseq ();
  qh_ctx_pin_if pin_rel ();
  qh_ctx_pin_if pin_resp ();
  qh_ctx_fill_if fill ();
  qh_axi_rd_if rd ();
  qh_axi_wr_if wr ();
  qh_regbus_if regs ();
  qh_events_t ev;

  qh_ctx u_ctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lk_sq    (lk_sq),
      .lk_rx    (lk_rx),
      .pin_sq   (pin_sq),
      .pin_tx   (pin_tx),
      .pin_rx   (pin_rx),
      .pin_reseq(pin_reseq),
      .pin_rel  (pin_rel),
      .pin_resp (pin_resp),
      .fill     (fill),
      .rd       (rd),
      .wr       (wr),
      .regs     (regs),
      .ev       (ev)
  );

  // Victim unpinned
  always_comb begin
    if (rst_n) begin
      assert (!u_ctx.do_alloc ||
              ((u_ctx.short_pins[u_ctx.alloc_idx] == '0) && (u_ctx.long_pins[u_ctx.alloc_idx] == '0)));
    end
  end

endmodule
