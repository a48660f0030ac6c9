// Fill broadcast and writeback gather between qh_ctx and the owners of the field groups
interface qh_ctx_fill_if;
  import qh_pkg::*;

  // Fill: every owner stores its group of the record in the cycle it is valid
  logic                 fill_valid;
  logic [CTX_IDX_W-1:0] fill_idx;
  logic [CONN_W-1:0]    fill_conn;
  qh_ctx_rec_t          fill_rec;

  // Gather: every owner returns its group exactly CTX_GATHER_LAT cycles after gather_valid
  logic                 gather_valid;
  logic [CTX_IDX_W-1:0] gather_idx;
  qh_ctx_sq_t           gather_sq;
  qh_ctx_snd_t          gather_snd;
  qh_ctx_rcv_t          gather_rcv;
  qh_ctx_win_t          gather_win;
  qh_ctx_rsp_t          gather_rsp;

  // Dirty marks: an owner pulses these whenever it writes its group of an entry
  logic                 sq_dirty;
  logic [CTX_IDX_W-1:0] sq_dirty_idx;
  logic                 snd_dirty;
  logic [CTX_IDX_W-1:0] snd_dirty_idx;
  logic                 rcv_dirty;
  logic [CTX_IDX_W-1:0] rcv_dirty_idx;
  logic                 rsp_dirty;
  logic [CTX_IDX_W-1:0] rsp_dirty_idx;

  modport ctx(output fill_valid, fill_idx, fill_conn, fill_rec, gather_valid, gather_idx,
              input gather_sq, gather_snd, gather_rcv, gather_win, gather_rsp, sq_dirty, sq_dirty_idx,
              snd_dirty, snd_dirty_idx, rcv_dirty, rcv_dirty_idx, rsp_dirty, rsp_dirty_idx);
  modport sq(input fill_valid, fill_idx, fill_conn, fill_rec, gather_valid, gather_idx,
             output gather_sq, sq_dirty, sq_dirty_idx);
  modport rel(input fill_valid, fill_idx, fill_conn, fill_rec, gather_valid, gather_idx,
              output gather_snd, snd_dirty, snd_dirty_idx);
  modport reseq(input fill_valid, fill_idx, fill_conn, fill_rec, gather_valid, gather_idx,
                output gather_rcv, gather_win, rcv_dirty, rcv_dirty_idx);
  modport resp(input fill_valid, fill_idx, fill_conn, fill_rec, gather_valid, gather_idx,
               output gather_rsp, rsp_dirty, rsp_dirty_idx);
endinterface
