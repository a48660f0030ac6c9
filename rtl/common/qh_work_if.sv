// Work items from qh_sq to qh_tx, each holding one long pin that qh_tx releases. qh_tx can give
// the unstarted items of a pinned connection whose path is down back to qh_sq, which rewinds the
// connection's sq_fetch to the oldest of them and answers a cycle later.
interface qh_work_if;
  import qh_pkg::*;

  logic     valid;
  logic     ready;
  qh_work_t item;

  logic                 back_valid;
  logic [CTX_IDX_W-1:0] back_idx;
  logic [WQE_IDX_W-1:0] back_index;
  logic [   PATH_W-1:0] back_path;
  logic                 back_done;
  logic                 back_ok;

  modport sq(output valid, item, back_done, back_ok, input ready, back_valid, back_idx, back_index,
             back_path);
  modport tx(input valid, item, back_done, back_ok, output ready, back_valid, back_idx, back_index,
             back_path);
  modport monitor(input valid, item, ready, back_valid, back_idx, back_index, back_path, back_done,
                  back_ok);
endinterface
