// Record pool of qh_reseq. Records wait until the cumulative point of their sequence passes them,
// and every advance of a connection with records parked queues up to release them, lowest PSN
// first. Completion entries go to qh_cq, start records to qh_resp and response records to qh_rel.
// A start record also leaves when the point lands exactly on its PSN, because the responder may
// run it once every earlier PSN is placed. The head advance loads its candidates into a register,
// one is picked per cycle, and the pick is released the cycle after with its body read from RAM.
module qh_reseq_pool
  import qh_pkg::*;
#(
    parameter int unsigned POOL = 64,
    parameter int unsigned ADV_DEPTH = 8,
    localparam int unsigned POOL_W = $clog2(POOL),
    localparam int unsigned HELD_W = POOL_W + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                        park_valid,
    input  logic           [CONN_W-1:0] park_conn,
    input  logic           [ PSN_W-1:0] park_psn,
    input  qh_rcv_record_t              park_record,
    output logic                        park_drop,

    input  logic                 adv_push,
    output logic                 adv_room,
    output logic                 adv_room_ahead,
    input  logic [CTX_IDX_W-1:0] adv_idx,
    input  logic [   CONN_W-1:0] adv_conn,
    input  logic                 adv_rsp,
    input  logic [    PSN_W-1:0] adv_from,
    input  logic [          8:0] adv_span,

    input  logic [CONN_W-1:0] match_conn,
    output logic              match_any,

    input  logic [CONN_W-1:0] last_conn,
    input  logic [       5:0] last_from,
    input  logic [       5:0] last_span,
    output logic              last_found,

    input  logic              reserve,
    input  logic              unreserve,
    output logic [HELD_W-1:0] held,
    output logic [  POOL-1:0] occupied,

    qh_cqe_if.producer cqe,

    output logic                   start_valid,
    input  logic                   start_ready,
    output logic [RSP_ENTRY_W-1:0] start_entry,

    output logic                 rec_valid,
    input  logic                 rec_ready,
    output logic [CTX_IDX_W-1:0] rec_idx,
    output logic [    PSN_W-1:0] rec_req_psn,
    output logic [          3:0] rec_status,
    output logic                 rec_last
);

  localparam int unsigned ADV_CW = $clog2(ADV_DEPTH + 1);
  localparam int unsigned OUT_DEPTH_CQE = 4;
  localparam int unsigned OUT_DEPTH_SMALL = 2;

  // Searched fields, held in flops
  typedef struct packed {
    logic [CONN_W-1:0] conn;
    logic [PSN_W-1:0]  psn;
    qh_rec_kind_e      kind;
    logic              rsp_last;
  } park_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0]   idx;
    logic [CONN_W-1:0]      conn;
    logic                   rsp;
    logic [PSN_W-1:0] from;
    logic [8:0]             span;
  } advance_t;

  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic [PSN_W-1:0]     req_psn;
    logic [3:0]           status;
    logic                 last;
  } answer_t;

  park_t                       pool       [POOL];
  logic           [  POOL-1:0] pool_valid;
  logic           [  POOL-1:0] pool_valid_next;
  qh_rcv_record_t              body_rd;
  logic                        free_found;
  logic           [POOL_W-1:0] free_pick;
  logic                        release_push;
  logic           [POOL_W-1:0] pick;

  // Free place, found a cycle ahead so that the body RAM is written from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_found <= 1'b1;
      free_pick  <= '0;
    end else begin
      free_found <= 1'b0;
      free_pick  <= '0;
      for (int i = POOL - 1; i >= 0; i--) begin
        if (!pool_valid_next[i]) begin
          free_found <= 1'b1;
          free_pick  <= POOL_W'(i);
        end
      end
    end
  end

  assign park_drop = park_valid && !free_found;
  assign occupied  = pool_valid;

  always_comb begin
    match_any = 1'b0;
    for (int i = 0; i < POOL; i++) begin
      if (pool_valid[i] && pool[i].conn == match_conn) match_any = 1'b1;
    end
  end

  // Last packet of a response inside a response advance
  always_comb begin
    logic [5:0] offset;
    last_found = 1'b0;
    for (int i = 0; i < POOL; i++) begin
      offset = pool[i].psn[5:0] - last_from;
      if (pool_valid[i] && pool[i].kind == REC_RESP && pool[i].rsp_last &&
          pool[i].conn == last_conn && offset < last_span)
        last_found = 1'b1;
    end
  end

  // Advances waiting to release
  logic                  adv_valid;
  logic                  adv_pop;
  advance_t              adv;
  logic     [ADV_CW-1:0] adv_count;

  qh_fifo #(
      .WIDTH($bits(advance_t)),
      .DEPTH(ADV_DEPTH)
  ) u_advance_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (adv_push),
      .in_ready (adv_room),
      .in_data  ({adv_idx, adv_conn, adv_rsp, adv_from, adv_span}),
      .out_valid(adv_valid),
      .out_ready(adv_pop),
      .out_data (adv),
      .count    (adv_count)
  );

  // Stages 1 and 2 of the pipeline may each push one
  assign adv_room_ahead = (adv_count <= ADV_CW'(ADV_DEPTH - 3));

  // Candidates of the head advance. No record of its range can park after it is loaded, because
  // every PSN it passes was placed, and so parked, before the advance was queued.
  logic [  POOL-1:0]      cand;
  logic [  POOL-1:0][8:0] cand_offset;
  logic [  POOL-1:0]      cand_q;
  logic [  POOL-1:0][8:0] cand_offset_q;
  logic                   job_busy;
  logic                   job_load;
  logic [CTX_IDX_W-1:0]   job_idx;

  always_comb begin
    logic [PSN_W-1:0] offset;
    logic             in_range;
    for (int i = 0; i < POOL; i++) begin
      offset = pool[i].psn - adv.from;
      in_range = (offset < PSN_W'(adv.span)) ||
          (pool[i].kind == REC_START && offset == PSN_W'(adv.span));
      cand[i] = pool_valid[i] && pool[i].conn == adv.conn &&
          ((pool[i].kind == REC_RESP) == adv.rsp) && in_range;
      cand_offset[i] = offset[8:0];
    end
  end

  // Lowest offset by a tree of pairwise compares, six levels deep, the lower place winning a tie
  logic              tree_found;
  logic [POOL_W-1:0] tree_pick;

  always_comb begin
    logic [2*POOL-1:0]             node_valid;
    logic [2*POOL-1:0][       8:0] node_offset;
    logic [2*POOL-1:0][POOL_W-1:0] node_pick;
    logic                          right;
    node_valid  = '0;
    node_offset = '0;
    node_pick   = '0;
    for (int i = 0; i < POOL; i++) begin
      node_valid[POOL+i]  = cand_q[i];
      node_offset[POOL+i] = cand_offset_q[i];
      node_pick[POOL+i]   = POOL_W'(i);
    end
    for (int n = POOL - 1; n >= 1; n--) begin
      right = node_valid[2*n+1] && (!node_valid[2*n] || (node_offset[2*n+1] < node_offset[2*n]));
      node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
      node_offset[n] = right ? node_offset[2*n+1] : node_offset[2*n];
      node_pick[n] = right ? node_pick[2*n+1] : node_pick[2*n];
    end
    tree_found = node_valid[1];
    tree_pick  = node_pick[1];
  end

  // A record leaves in three steps: the pick, the release that reads its body, and the push a
  // cycle later. The room test of the release counts that push too.
  qh_rec_kind_e                   pick_kind;
  logic                           pick_valid;
  logic                           pick_take;
  // The kind travels in out_kind, from the flops
  /* verilator lint_off UNUSEDSIGNAL */
  qh_rcv_record_t                 out_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           dest_room;
  logic                           out_valid;
  qh_rec_kind_e                   out_kind;
  logic           [CTX_IDX_W-1:0] out_idx;
  logic           [          2:0] cqe_level;
  logic           [          1:0] start_level;
  logic           [          1:0] rec_level;
  logic           [          2:0] cqe_due;
  logic           [          1:0] start_due;
  logic           [          1:0] rec_due;

  assign job_busy = (cand_q != '0) || pick_valid;
  assign job_load = adv_valid && !job_busy;
  assign adv_pop = job_load;

  assign cqe_due   = cqe_level + 3'(out_valid && out_kind == REC_CQE);
  assign start_due = start_level + 2'(out_valid && out_kind == REC_START);
  assign rec_due   = rec_level + 2'(out_valid && out_kind == REC_RESP);

  always_comb begin
    unique case (pick_kind)
      REC_START: dest_room = (start_due < 2'(OUT_DEPTH_SMALL));
      REC_RESP:  dest_room = (rec_due < 2'(OUT_DEPTH_SMALL));
      default:   dest_room = (cqe_due < 3'(OUT_DEPTH_CQE));
    endcase
  end

  assign release_push = pick_valid && dest_room;
  assign pick_take = !pick_valid || release_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_q     <= '0;
      pick_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      if (job_load) cand_q <= cand;
      else if (pick_take && tree_found) cand_q[tree_pick] <= 1'b0;
      if (pick_take) pick_valid <= tree_found;
      out_valid <= release_push;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      cand_offset_q <= cand_offset;
      job_idx <= adv.idx;
    end
    if (pick_take) begin
      pick <= tree_pick;
      pick_kind <= pool[tree_pick].kind;
    end
    out_kind <= pick_kind;
    out_idx  <= job_idx;
  end

  assign out_record = body_rd;

  // Count of records parked plus record packets marked and not yet placed or cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(reserve) - HELD_W'(unreserve) - HELD_W'(release_push);
    end
  end

  always_comb begin
    pool_valid_next = pool_valid;
    if (release_push) pool_valid_next[pick] = 1'b0;
    if (park_valid && free_found) pool_valid_next[free_pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_valid <= '0;
    end else begin
      pool_valid <= pool_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (park_valid && free_found) begin
      pool[free_pick].conn     <= park_conn;
      pool[free_pick].psn      <= park_psn;
      pool[free_pick].kind     <= park_record.kind;
      pool[free_pick].rsp_last <= park_record.rsp_last;
    end
  end

  // Record bodies. A place given back by a pick is written no earlier than the cycle after, when
  // the read of the pick is done.
  qh_ram_1r1w #(
      .WIDTH($bits(qh_rcv_record_t)),
      .DEPTH(POOL)
  ) u_body_ram (
      .clk    (clk),
      .rd_en  (release_push),
      .rd_addr(pick),
      .rd_data(body_rd),
      .wr_en  (park_valid && free_found),
      .wr_addr(free_pick),
      .wr_data(park_record)
  );

  // Completion entries
  qh_cqe_t            cqe_in;
  qh_cqe_t            cqe_out_entry;
  logic    [CQ_W-1:0] cqe_out_cq;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic               cqe_room;
  logic               start_room;
  logic               rec_room;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cqe_in           = '0;
    cqe_in.conn      = out_record.conn;
    cqe_in.opcode    = out_record.opcode;
    cqe_in.status    = CQE_OK;
    cqe_in.length    = out_record.length;
    cqe_in.imm       = out_record.imm;
    cqe_in.wqe_index = out_record.slot;
    cqe_in.ring      = out_record.ring;
    cqe_in.src_node  = out_record.src_node;
    cqe_in.src_conn  = out_record.src_conn;
  end

  qh_fifo #(
      .WIDTH(CQ_W + $bits(qh_cqe_t)),
      .DEPTH(OUT_DEPTH_CQE)
  ) u_cqe_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid && out_kind == REC_CQE),
      .in_ready (cqe_room),
      .in_data  ({out_record.cq, cqe_in}),
      .out_valid(cqe.valid),
      .out_ready(cqe.ready),
      .out_data ({cqe_out_cq, cqe_out_entry}),
      .count    (cqe_level)
  );

  assign cqe.cq         = cqe_out_cq;
  assign cqe.cqe        = cqe_out_entry;
  assign cqe.ctx_idx    = '0;
  assign cqe.queued     = 1'b0;
  assign cqe.queued_idx = '0;

  // Start records
  qh_fifo #(
      .WIDTH(RSP_ENTRY_W),
      .DEPTH(OUT_DEPTH_SMALL)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid && out_kind == REC_START),
      .in_ready (start_room),
      .in_data  (out_record.rsp_entry),
      .out_valid(start_valid),
      .out_ready(start_ready),
      .out_data (start_entry),
      .count    (start_level)
  );

  // Response records, with the request PSN and status the response packet carried in aux
  answer_t answer_in;
  answer_t answer_out;

  assign answer_in = '{
          idx: out_idx,
          req_psn: out_record.imm[PSN_W-1:0],
          status: out_record.imm[27:24],
          last: out_record.rsp_last
      };

  qh_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(OUT_DEPTH_SMALL)
  ) u_answer_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid && out_kind == REC_RESP),
      .in_ready (rec_room),
      .in_data  (answer_in),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (answer_out),
      .count    (rec_level)
  );

  assign rec_idx     = answer_out.idx;
  assign rec_req_psn = answer_out.req_psn;
  assign rec_status  = answer_out.status;
  assign rec_last    = answer_out.last;

endmodule
