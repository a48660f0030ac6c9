// Pin count changes on a cached context entry
interface qh_ctx_pin_if;
  import qh_pkg::*;

  // Taken every cycle. Acquire is legal only on an entry the caller already holds pinned.
  logic                 valid;
  logic                 acquire;
  logic                 is_long;
  logic [CTX_IDX_W-1:0] idx;

  modport holder(output valid, acquire, is_long, idx);
  modport ctx(input valid, acquire, is_long, idx);
endinterface
