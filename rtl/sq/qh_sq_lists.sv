// Per-destination connection lists and the DRR ring of qh_sq. Each destination's list is circular
// and only its tail is stored, so the head is the tail's successor. Every slot also keeps the
// connection of its successor, which lets a visit learn the head connection from the tail alone.
// Operations run one at a time because they share the RAMs, and the slowest takes four cycles.
// Which destinations hold a list is kept in a bitmap RAM rather than in the tails, so that no
// RAM needs clearing after reset and the lists take inserts from the first cycle.
module qh_sq_lists
  import qh_pkg::*;
  import qh_sq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New connection at the tail of its destination's list
    input  logic              insert_valid,
    output logic              insert_ready,
    input  logic [SLOT_W-1:0] insert_slot,
    input  logic [CONN_W-1:0] insert_conn,
    input  logic [DEST_W-1:0] insert_dest,

    // End of a visit: the head moves to the tail, or leaves the list
    input  logic                  finish_valid,
    output logic                  finish_ready,
    input  logic                  finish_remove,
    input  logic     [DEST_W-1:0] finish_dest,
    input  logic     [SLOT_W-1:0] finish_head,
    input  deficit_t              finish_deficit,

    // Start of a visit
    input  logic                  visit_allowed,
    output logic                  visit_start,
    output logic                  visit_valid,
    output logic     [DEST_W-1:0] visit_dest,
    output deficit_t              visit_deficit,
    output logic     [SLOT_W-1:0] visit_head,
    output logic     [CONN_W-1:0] visit_conn,

    // A removed connection gives its slot back
    output logic              slot_free_valid,
    output logic [SLOT_W-1:0] slot_free,

    output logic [SLOT_W:0] ring_count
);

  localparam int unsigned N_DESTS = 1 << DEST_W;
  localparam int unsigned RING_DEPTH = N_SLOTS;
  localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH);
  localparam int unsigned INSERT_W = SLOT_W + CONN_W + DEST_W;
  localparam int unsigned FINISH_W = 1 + DEST_W + SLOT_W + DEFICIT_W;
  localparam int unsigned USED_W = 64;
  localparam int unsigned USED_BIT_W = $clog2(USED_W);
  localparam int unsigned USED_WORDS = N_DESTS / USED_W;
  localparam int unsigned USED_WORD_W = DEST_W - USED_BIT_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_VISIT_TAIL,
    ST_VISIT_SLOT,
    ST_VISIT_OUT,
    ST_INSERT_TAIL,
    ST_INSERT_SLOT,
    ST_INSERT_LINK,
    ST_REMOVE_LINK
  } state_e;

  state_e state;

  // Request queues
  logic ins_valid;
  logic ins_pop;
  logic [SLOT_W-1:0] ins_slot;
  logic [CONN_W-1:0] ins_conn;
  logic [DEST_W-1:0] ins_dest;
  logic fin_valid;
  logic fin_pop;
  logic fin_remove;
  logic [DEST_W-1:0] fin_dest;
  logic [SLOT_W-1:0] fin_head;
  deficit_t fin_deficit;
  // Queue levels and in_ready of queues that cannot overflow are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] ins_count;
  logic [2:0] fin_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qh_fifo #(
      .WIDTH(INSERT_W),
      .DEPTH(4)
  ) u_insert_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (insert_valid),
      .in_ready (insert_ready),
      .in_data  ({insert_slot, insert_conn, insert_dest}),
      .out_valid(ins_valid),
      .out_ready(ins_pop),
      .out_data ({ins_slot, ins_conn, ins_dest}),
      .count    (ins_count)
  );

  qh_fifo #(
      .WIDTH(FINISH_W),
      .DEPTH(4)
  ) u_finish_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (finish_valid),
      .in_ready (finish_ready),
      .in_data  ({finish_remove, finish_dest, finish_head, finish_deficit}),
      .out_valid(fin_valid),
      .out_ready(fin_pop),
      .out_data ({fin_remove, fin_dest, fin_head, fin_deficit}),
      .count    (fin_count)
  );

  logic [DEST_W-1:0] op_dest;

  // RAM ports
  logic tail_rd_en;
  logic [DEST_W-1:0] tail_rd_addr;
  tail_entry_t tail_rd_data;
  logic tail_wr_en;
  logic [DEST_W-1:0] tail_wr_addr;
  tail_entry_t tail_wr_data;

  logic slot_rd_en;
  logic [SLOT_W-1:0] slot_rd_addr;
  slot_entry_t slot_rd_data;
  logic slot_wr_en;
  logic [SLOT_W-1:0] slot_wr_addr;
  slot_entry_t slot_wr_data;

  logic ring_rd_en;
  ring_entry_t ring_rd_data;
  logic ring_push;
  ring_entry_t ring_wr_data;
  logic [RING_PTR_W-1:0] ring_rd_ptr;
  logic [RING_PTR_W-1:0] ring_wr_ptr;

  qh_ram_1r1w #(
      .WIDTH($bits(tail_entry_t)),
      .DEPTH(N_DESTS)
  ) u_tail_ram (
      .clk    (clk),
      .rd_en  (tail_rd_en),
      .rd_addr(tail_rd_addr),
      .rd_data(tail_rd_data),
      .wr_en  (tail_wr_en),
      .wr_addr(tail_wr_addr),
      .wr_data(tail_wr_data)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(slot_entry_t)),
      .DEPTH(N_SLOTS)
  ) u_slot_ram (
      .clk    (clk),
      .rd_en  (slot_rd_en),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_data),
      .wr_en  (slot_wr_en),
      .wr_addr(slot_wr_addr),
      .wr_data(slot_wr_data)
  );

  qh_ram_1r1w #(
      .WIDTH($bits(ring_entry_t)),
      .DEPTH(RING_DEPTH)
  ) u_ring_ram (
      .clk    (clk),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_ptr),
      .rd_data(ring_rd_data),
      .wr_en  (ring_push),
      .wr_addr(ring_wr_ptr),
      .wr_data(ring_wr_data)
  );

  // Destinations holding a list, 64 to a word. A word never written since reset reads as zero,
  // because the RAM itself is not cleared.
  logic used_rd_en;
  logic [USED_WORD_W-1:0] used_rd_addr;
  logic [USED_W-1:0] used_rd_data;
  logic used_wr_en;
  logic used_set;
  logic [USED_W-1:0] used_wr_data;
  logic [USED_WORDS-1:0] used_written;
  logic [USED_W-1:0] used_word;
  logic tail_valid;

  qh_ram_1r1w #(
      .WIDTH(USED_W),
      .DEPTH(USED_WORDS)
  ) u_used_ram (
      .clk    (clk),
      .rd_en  (used_rd_en),
      .rd_addr(used_rd_addr),
      .rd_data(used_rd_data),
      .wr_en  (used_wr_en),
      .wr_addr(op_dest[DEST_W-1:USED_BIT_W]),
      .wr_data(used_wr_data)
  );

  assign used_word  = used_written[op_dest[DEST_W-1:USED_BIT_W]] ? used_rd_data : '0;
  assign tail_valid = used_word[op_dest[USED_BIT_W-1:0]];

  always_comb begin
    used_wr_data = used_word;
    used_wr_data[op_dest[USED_BIT_W-1:0]] = used_set;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) used_written <= '0;
    else if (used_wr_en) used_written[op_dest[DEST_W-1:USED_BIT_W]] <= 1'b1;
  end

  // Operation registers
  logic [SLOT_W-1:0] op_slot;
  logic [CONN_W-1:0] op_conn;
  deficit_t op_deficit;
  logic [SLOT_W-1:0] op_tail;
  slot_entry_t op_link;

  logic start_finish;
  logic start_insert;
  logic start_visit;

  assign start_finish = (state == ST_IDLE) && fin_valid;
  assign start_insert = (state == ST_IDLE) && !fin_valid && ins_valid;
  assign start_visit = (state == ST_IDLE) && !fin_valid && !ins_valid && visit_allowed &&
      (ring_count != '0);
  assign fin_pop = start_finish;
  assign ins_pop = start_insert;
  assign visit_start = start_visit;
  assign ring_rd_en = start_visit;

  // RAM access per state
  always_comb begin
    tail_rd_en = 1'b0;
    tail_rd_addr = op_dest;
    tail_wr_en = 1'b0;
    tail_wr_addr = op_dest;
    tail_wr_data = '{slot: op_slot};
    slot_rd_en = 1'b0;
    slot_rd_addr = op_slot;
    slot_wr_en = 1'b0;
    slot_wr_addr = op_slot;
    slot_wr_data = op_link;
    ring_push = 1'b0;
    ring_wr_data = '{dest: op_dest, deficit: op_deficit};
    slot_free_valid = 1'b0;
    slot_free = op_slot;
    visit_valid = 1'b0;
    used_rd_en = 1'b0;
    used_rd_addr = fin_dest[DEST_W-1:USED_BIT_W];
    used_wr_en = 1'b0;
    used_set = 1'b0;

    unique case (state)
      ST_IDLE: begin
        if (start_finish && !fin_remove) begin
          // Rotation: the head becomes the tail, the list itself is unchanged
          tail_wr_en = 1'b1;
          tail_wr_addr = fin_dest;
          tail_wr_data = '{slot: fin_head};
          ring_push = 1'b1;
          ring_wr_data = '{dest: fin_dest, deficit: fin_deficit};
        end else if (start_finish) begin
          tail_rd_en   = 1'b1;
          tail_rd_addr = fin_dest;
          slot_rd_en   = 1'b1;
          slot_rd_addr = fin_head;
          used_rd_en   = 1'b1;
        end else if (start_insert) begin
          tail_rd_en   = 1'b1;
          tail_rd_addr = ins_dest;
          used_rd_en   = 1'b1;
          used_rd_addr = ins_dest[DEST_W-1:USED_BIT_W];
        end
      end

      ST_VISIT_TAIL: begin
        tail_rd_en   = 1'b1;
        tail_rd_addr = ring_rd_data.dest;
      end

      ST_VISIT_SLOT: begin
        slot_rd_en   = 1'b1;
        slot_rd_addr = tail_rd_data.slot;
      end

      ST_VISIT_OUT: begin
        visit_valid = 1'b1;
      end

      ST_INSERT_TAIL: begin
        if (!tail_valid) begin
          // First connection of the destination: a list of one, and the destination joins the ring
          tail_wr_en = 1'b1;
          used_wr_en = 1'b1;
          used_set = 1'b1;
          slot_wr_en = 1'b1;
          slot_wr_data = '{next: op_slot, next_conn: op_conn};
          ring_push = 1'b1;
          ring_wr_data = '{dest: op_dest, deficit: '0};
        end else begin
          slot_rd_en   = 1'b1;
          slot_rd_addr = tail_rd_data.slot;
        end
      end

      ST_INSERT_SLOT: begin
        tail_wr_en   = 1'b1;
        slot_wr_en   = 1'b1;
        slot_wr_addr = op_tail;
        slot_wr_data = '{next: op_slot, next_conn: op_conn};
      end

      ST_INSERT_LINK: begin
        slot_wr_en = 1'b1;
      end

      ST_REMOVE_LINK: begin
        slot_free_valid = 1'b1;
        if (slot_rd_data.next == op_slot) begin
          used_wr_en = 1'b1;
        end else begin
          slot_wr_en = 1'b1;
          slot_wr_addr = tail_rd_data.slot;
          slot_wr_data = slot_rd_data;
          ring_push = 1'b1;
        end
      end

      default: ;
    endcase
  end

  assign visit_dest = op_dest;
  assign visit_deficit = op_deficit;
  assign visit_head = slot_rd_data.next;
  assign visit_conn = slot_rd_data.next_conn;

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      op_dest <= '0;
      op_slot <= '0;
      op_conn <= '0;
      op_deficit <= '0;
      op_tail <= '0;
      op_link <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start_finish && fin_remove) begin
            op_dest <= fin_dest;
            op_slot <= fin_head;
            op_deficit <= fin_deficit;
            state <= ST_REMOVE_LINK;
          end else if (start_insert) begin
            op_dest <= ins_dest;
            op_slot <= ins_slot;
            op_conn <= ins_conn;
            state   <= ST_INSERT_TAIL;
          end else if (start_visit) begin
            state <= ST_VISIT_TAIL;
          end
        end

        ST_VISIT_TAIL: begin
          op_dest <= ring_rd_data.dest;
          op_deficit <= ring_rd_data.deficit;
          state <= ST_VISIT_SLOT;
        end

        ST_VISIT_SLOT: begin
          state <= ST_VISIT_OUT;
        end

        ST_VISIT_OUT: begin
          state <= ST_IDLE;
        end

        ST_INSERT_TAIL: begin
          op_tail <= tail_rd_data.slot;
          state   <= tail_valid ? ST_INSERT_SLOT : ST_IDLE;
        end

        ST_INSERT_SLOT: begin
          op_link <= slot_rd_data;
          state   <= ST_INSERT_LINK;
        end

        ST_INSERT_LINK: begin
          state <= ST_IDLE;
        end

        ST_REMOVE_LINK: begin
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase

    end
  end

  // Ring pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_rd_ptr <= '0;
      ring_wr_ptr <= '0;
      ring_count  <= '0;
    end else begin
      if (ring_rd_en) ring_rd_ptr <= ring_rd_ptr + 1'b1;
      if (ring_push) ring_wr_ptr <= ring_wr_ptr + 1'b1;
      ring_count <= ring_count + (SLOT_W + 1)'(ring_push) - (SLOT_W + 1)'(ring_rd_en);
    end
  end

endmodule
