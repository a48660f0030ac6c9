// Start records released by qh_reseq and placed reports of atomics from qh_resp
interface qh_rstart_if;
  import qh_pkg::*;

  // Every earlier PSN of the entry's connection is placed
  logic                   start_valid;
  logic                   start_ready;
  logic [RSP_ENTRY_W-1:0] start_entry;

  // An atomic has written host memory, its request PSN is now placed
  logic                   placed_valid;
  logic                   placed_ready;
  logic [  CTX_IDX_W-1:0] placed_idx;
  logic [      PSN_W-1:0] placed_psn;

  modport reseq(
      output start_valid, start_entry, placed_ready,
      input start_ready, placed_valid, placed_idx, placed_psn
  );
  modport resp(
      input start_valid, start_entry, placed_ready,
      output start_ready, placed_valid, placed_idx, placed_psn
  );
endinterface
