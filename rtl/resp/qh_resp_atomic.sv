// Atomic engine of the responder. An atomic takes one of 8 slots when its one-beat line read is
// issued and keeps it until its last AXI response, because R data cannot be held back while the
// write may wait for an ID. The ALU works on the 8 bytes at address bits 5:3 of the beat, and the
// write is one beat with wstrb on those bytes. Completed slots are handed back one per cycle. An
// atomic that was drained before its read still takes a slot, only to fetch its request PSN for
// the placed report, and its slot completes without touching host memory.
module qh_resp_atomic
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries ready to issue their read, and the kind of every entry
    input logic          [RSP_ENTRIES-1:0] want_issue,
    input qh_rsp_flops_t                   entries   [RSP_ENTRIES],

    output logic                   issue_valid,
    output logic [RSP_ENTRY_W-1:0] issue_entry,

    // Atomic fields written at intake
    input logic                             atomic_wr_en,
    input logic           [RSP_ENTRY_W-1:0] atomic_wr_addr,
    input qh_rsp_atomic_t                   atomic_wr_data,

    // Completion: the original value, and an error if either AXI response failed
    output logic                             done_valid,
    input  logic                             done_ready,
    output logic           [RSP_ENTRY_W-1:0] done_entry,
    output logic                             done_error,
    output qh_rsp_result_t                   done_result,
    output logic           [      PSN_W-1:0] done_psn,

    output logic [RSP_SLOTS-1:0] slot_busy,

    qh_axi_rd_if.client rd,
    qh_axi_wr_if.client wr
);

  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_LOAD  = 3'd1,
    SLOT_READ  = 3'd2,
    SLOT_WRITE = 3'd3,
    SLOT_BRESP = 3'd4,
    SLOT_DONE  = 3'd5
  } slot_state_e;

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_ADDR = 2'd1,
    WR_DATA = 2'd2
  } wr_state_e;

  typedef struct packed {
    slot_state_e            state;
    logic [RSP_ENTRY_W-1:0] entry;
    qh_rsp_kind_e           kind;
    logic [AXI_AW-1:0]      addr;
    logic [63:0]            operand;
    logic [63:0]            swap;
    logic [PSN_W-1:0]       psn;
    logic [63:0]            value;
    logic                   error;
    logic                   skip;
  } slot_t;

  slot_t slots[RSP_SLOTS];
  logic [RSP_ENTRIES-1:0][RSP_SLOT_W-1:0] slot_of;

  logic [RSP_ENTRIES-1:0] skip_held;
  logic [RSP_ENTRIES-1:0] may_issue;

  logic [RSP_SLOTS-1:0] slot_free;
  logic [RSP_SLOTS-1:0] slot_wants_write;
  logic [RSP_SLOTS-1:0] slot_done;
  logic any_free;
  logic [RSP_SLOT_W-1:0] free_slot;

  logic fetch_valid;
  logic [RSP_ENTRY_W-1:0] fetch_entry;
  logic [RSP_SLOT_W-1:0] fetch_slot;
  logic store_valid;
  logic [RSP_ENTRY_W-1:0] store_entry;
  qh_rsp_atomic_t store_data;

  logic load_valid;
  logic [RSP_SLOT_W-1:0] load_slot;
  qh_rsp_atomic_t load_data;

  logic ar_valid_q;
  logic [AXI_AW-1:0] ar_addr_q;
  logic [RSP_ENTRY_W-1:0] ar_entry_q;

  logic beat_valid;
  logic [RSP_SLOT_W-1:0] beat_slot;
  logic [63:0] beat_word;
  logic beat_error;

  logic [RSP_SLOT_W-1:0] r_slot;
  logic [RSP_SLOT_W-1:0] b_slot;

  wr_state_e wr_state;
  logic [RSP_SLOT_W-1:0] wr_slot;
  logic any_write;
  logic [RSP_SLOT_W-1:0] write_slot;
  logic [RSP_SLOT_W-1:0] done_slot;

  logic [63:0] beat_word_next;
  logic [63:0] alu_value;
  logic alu_write;

  // Slot summaries
  always_comb begin
    for (int unsigned s = 0; s < RSP_SLOTS; s++) begin
      slot_free[s] = (slots[s].state == SLOT_FREE);
      slot_busy[s] = !slot_free[s];
      slot_wants_write[s] = (slots[s].state == SLOT_WRITE);
      slot_done[s] = (slots[s].state == SLOT_DONE);
    end
    any_free   = |slot_free;
    any_write  = |slot_wants_write;
    free_slot  = '0;
    write_slot = '0;
    done_slot  = '0;
    for (int s = RSP_SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) free_slot = RSP_SLOT_W'(s);
      if (slot_wants_write[s]) write_slot = RSP_SLOT_W'(s);
      if (slot_done[s]) done_slot = RSP_SLOT_W'(s);
    end
  end

  // Issue: lowest waiting entry, one every third cycle while the AR register is empty. The RAM is
  // read in the cycle after the issue from registers. A drained atomic stays in its issue state
  // while its slot runs, so it is masked here until it is done.
  assign may_issue = want_issue & ~skip_held;

  always_comb begin
    issue_entry = '0;
    for (int e = RSP_ENTRIES - 1; e >= 0; e--) begin
      if (may_issue[e]) issue_entry = RSP_ENTRY_W'(e);
    end
  end

  assign issue_valid = (|may_issue) && any_free && !fetch_valid && !load_valid && !ar_valid_q;

  // R and B find their slot through the entry number in the tag
  assign r_slot = slot_of[rd.r_tag[RSP_ENTRY_W-1:0]];
  assign b_slot = slot_of[wr.b_tag[RSP_ENTRY_W-1:0]];

  always_comb begin
    logic [2:0] word;
    word = slots[r_slot].addr[5:3];
    beat_word_next = rd.r_data[64*word+:64];
  end

  // New value from the registered beat
  always_comb begin
    alu_value = beat_word;
    alu_write = 1'b0;
    if (!beat_error) begin
      if (slots[beat_slot].kind == RSP_FETCH_ADD) begin
        alu_value = beat_word + slots[beat_slot].operand;
        alu_write = 1'b1;
      end else begin
        alu_value = slots[beat_slot].swap;
        alu_write = (beat_word == slots[beat_slot].operand);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < RSP_SLOTS; s++) slots[s] <= '0;
      slot_of <= '0;
      skip_held <= '0;
      fetch_valid <= 1'b0;
      fetch_entry <= '0;
      fetch_slot <= '0;
      store_valid <= 1'b0;
      store_entry <= '0;
      store_data <= '0;
      load_valid <= 1'b0;
      load_slot <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_entry_q <= '0;
      beat_valid <= 1'b0;
      beat_slot <= '0;
      beat_word <= '0;
      beat_error <= 1'b0;
      wr_state <= WR_IDLE;
      wr_slot <= '0;
    end else begin
      store_valid <= atomic_wr_en;
      store_entry <= atomic_wr_addr;
      store_data <= atomic_wr_data;

      // Issue, operand read and slot load
      fetch_valid <= issue_valid;
      fetch_entry <= issue_entry;
      fetch_slot <= free_slot;
      load_valid <= fetch_valid;
      load_slot <= fetch_slot;
      if (issue_valid) begin
        slots[free_slot].state <= SLOT_LOAD;
        slots[free_slot].entry <= issue_entry;
        slots[free_slot].kind <= entries[issue_entry].kind;
        slots[free_slot].error <= 1'b0;
        slots[free_slot].skip <= entries[issue_entry].drain;
        slot_of[issue_entry] <= free_slot;
        if (entries[issue_entry].drain) skip_held[issue_entry] <= 1'b1;
      end
      if (load_valid) begin
        slots[load_slot].state <= slots[load_slot].skip ? SLOT_DONE : SLOT_READ;
        slots[load_slot].addr <= load_data.addr;
        slots[load_slot].operand <= load_data.compare_add;
        slots[load_slot].swap <= load_data.swap;
        slots[load_slot].psn <= load_data.req_psn;
      end
      if (load_valid && !slots[load_slot].skip) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= {load_data.addr[AXI_AW-1:6], 6'b0};
        ar_entry_q <= slots[load_slot].entry;
      end else if (rd.ar_ready) begin
        ar_valid_q <= 1'b0;
      end

      // Line read returns
      beat_valid <= rd.r_valid;
      beat_slot  <= r_slot;
      beat_word  <= beat_word_next;
      beat_error <= rd.r_resp[1];

      if (beat_valid) begin
        slots[beat_slot].value   <= beat_word;
        slots[beat_slot].operand <= alu_value;
        slots[beat_slot].error   <= beat_error;
        slots[beat_slot].state   <= alu_write ? SLOT_WRITE : SLOT_DONE;
      end

      // One write at a time: address, then its single beat
      case (wr_state)
        WR_IDLE: begin
          if (any_write) begin
            wr_state <= WR_ADDR;
            wr_slot <= write_slot;
            slots[write_slot].state <= SLOT_BRESP;
          end
        end
        WR_ADDR: if (wr.aw_ready) wr_state <= WR_DATA;
        WR_DATA: if (wr.w_ready) wr_state <= WR_IDLE;
        default: wr_state <= WR_IDLE;
      endcase

      if (wr.b_valid) begin
        slots[b_slot].state <= SLOT_DONE;
        if (wr.b_resp[1]) slots[b_slot].error <= 1'b1;
      end

      if (done_valid && done_ready) begin
        slots[done_slot].state <= SLOT_FREE;
        skip_held[slots[done_slot].entry] <= 1'b0;
      end
    end
  end

  // AXI read of the line
  assign rd.ar_valid = ar_valid_q;
  assign rd.ar_addr  = ar_addr_q;
  assign rd.ar_len   = '0;
  assign rd.ar_tag   = CLIENT_TAG_W'(ar_entry_q);

  // AXI write of the 8 bytes
  always_comb begin
    logic [2:0] word;
    word = slots[wr_slot].addr[5:3];
    wr.aw_valid = (wr_state == WR_ADDR);
    wr.aw_addr = {slots[wr_slot].addr[AXI_AW-1:6], 6'b0};
    wr.aw_len = '0;
    wr.aw_tag = CLIENT_TAG_W'(slots[wr_slot].entry);
    wr.w_valid = (wr_state == WR_DATA);
    wr.w_data = AXI_DW'(slots[wr_slot].operand) << (64 * word);
    wr.w_strb = AXI_SW'(8'hFF) << (8 * word);
    wr.w_last = 1'b1;
  end

  assign done_valid = |slot_done;
  assign done_entry = slots[done_slot].entry;
  assign done_error = slots[done_slot].error;
  assign done_result = slots[done_slot].value;
  assign done_psn = slots[done_slot].psn;

  qh_ram_1r1w #(
      .WIDTH($bits(qh_rsp_atomic_t)),
      .DEPTH(RSP_ENTRIES)
  ) u_atomics (
      .clk    (clk),
      .rd_en  (fetch_valid),
      .rd_addr(fetch_entry),
      .rd_data(load_data),
      .wr_en  (store_valid),
      .wr_addr(store_entry),
      .wr_data(store_data)
  );

endmodule
