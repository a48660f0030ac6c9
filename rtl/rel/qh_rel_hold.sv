// Holds at qh_sq, worked out from the new state of every pass that touches an entry. A full window
// or a pinned path that is down does not hold a connection in error, so that its flushed work
// still passes.
module qh_rel_hold
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input qh_cfg_t                cfg,
    input logic     [  PSN_W-1:0] next_psn,
    input logic     [  PSN_W-1:0] una,
    input logic     [ CWND_W-1:0] cwnd,
    input logic                   error,
    input logic                   paced,
    input logic                   stranded,
    input logic     [COUNT_W-1:0] count_next,
    input logic     [READS_W-1:0] reads_next,
    input logic                   fence_wait,
    input logic                   fence_start,
    input logic                   hold_update,
    input logic                   blocked,

    output logic fence_wait_next,
    output logic block_d,
    output logic unblock_d
);

  // qh_sq stops scheduling a connection this deep in messages, leaving room for the work items it
  // has already fetched, so that qh_tx rarely meets a refused message start
  localparam int unsigned BLOCK_AT = 4;

  logic table_deep;
  logic window_full;
  logic hold;

  assign table_deep = (count_next >= COUNT_W'(BLOCK_AT));
  assign window_full = !error && ((next_psn - una) >= PSN_W'(window_of(cwnd, cfg.window)));
  assign fence_wait_next = (fence_wait || fence_start) && (reads_next != '0);
  assign hold = table_deep || window_full || paced || fence_wait_next || (stranded && !error);
  assign block_d = hold_update && hold && !blocked;
  assign unblock_d = hold_update && !hold && blocked;

endmodule
