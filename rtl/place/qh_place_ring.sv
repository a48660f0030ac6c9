// Receive rings for sends. Each ring keeps its registers in flops and up to four slot numbers read
// ahead from its free list, which a scan visiting one ring per cycle tops up one entry at a time.
// One busy ring at a time also gets a stream that reads its free list a whole line at a time into
// a 128-entry buffer. A send is looked up in one cycle and decided from the copy in the next.
module qh_place_ring
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    qh_regbus_if.unit   regs,
    qh_axi_rd_if.client rd,

    // Lookup of the send at the head of the command queue
    input  logic [RRING_W-1:0] look_ring,
    input  logic               look_go,
    output logic               look_hold,

    // Decision on the send that was looked up
    input  logic               alloc_valid,
    input  logic [ PLEN_W-1:0] alloc_len,
    input  logic               alloc_at_epsn,
    input  logic               alloc_take,
    output logic               alloc_fault,
    output logic               alloc_ok,
    output logic [ AXI_AW-1:0] alloc_addr,
    output logic [RSLOT_W-1:0] alloc_slot,
    output logic [   CQ_W-1:0] alloc_cq
);

  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned READS = 4;
  localparam int unsigned READ_W = 2;
  localparam int unsigned BASE_LSB = 12;
  localparam int unsigned BASE_W = AXI_AW - BASE_LSB;
  localparam int unsigned WORD_W = 5;
  localparam int unsigned LINE_WORDS = 32;
  localparam int unsigned ROWS = 4;
  localparam int unsigned ROW_W = 2;
  localparam int unsigned STREAM = ROWS * LINE_WORDS;
  localparam int unsigned STREAM_W = 7;
  localparam logic [3:0] SLOT_LOG2_MIN = 4'd6;
  localparam logic [3:0] SLOT_LOG2_MAX = 4'd12;

  typedef enum logic [2:0] {
    F_BASE_LO,
    F_BASE_HI,
    F_CFG,
    F_PI,
    F_CI
  } field_e;

  typedef struct packed {
    logic [RRING_W-1:0] ring;
    logic [AHEAD_W-1:0] position;
    logic [WORD_W-1:0]  word;
    logic               cancel;
  } read_t;

  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [WORD_W-1:0] first;
    logic [WORD_W:0]   count;
    logic [WORD_W-1:0] wrap;
    logic              cancel;
  } line_read_t;

  // Ring state
  logic [BASE_W-1:0] base[N_RRINGS];
  logic [3:0] size_log2[N_RRINGS];
  logic [3:0] slot_log2[N_RRINGS];
  logic [CQ_W-1:0] cq[N_RRINGS];
  logic [N_RRINGS-1:0] enable;
  logic [15:0] pi[N_RRINGS];
  logic [15:0] ci[N_RRINGS];
  logic [COUNT_W-1:0] ahead[N_RRINGS];
  logic [AHEAD-1:0] held[N_RRINGS];
  logic [RSLOT_W-1:0] ahead_slot[N_RRINGS][AHEAD];

  // Register access
  logic reg_hit;
  logic [RRING_W-1:0] reg_ring;
  field_e reg_field;
  logic reg_write;
  logic cfg_write;
  logic [31:0] rdata_q;

  // Read-ahead scan
  logic [RRING_W-1:0] scan;
  logic [15:0] scan_entry;
  logic [15:0] scan_free;
  logic scan_want;
  logic scan_issue;
  logic [READS-1:0] read_busy;
  read_t reads[READS];
  logic read_free_found;
  logic [READ_W-1:0] read_free;
  // Entries are 16-bit, so bit 0 is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_AW-1:0] entry_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_valid_q;
  logic ar_room;
  logic turn_stream;

  // Stream of the busy ring
  logic stream_on;
  logic [RRING_W-1:0] stream_ring;
  logic [15:0] stream_next;
  logic [RSLOT_W-1:0] stream_slot[STREAM];
  logic [STREAM-1:0] stream_held;
  logic [READS-1:0] line_busy;
  line_read_t line_reads[READS];
  logic line_free_found;
  logic [READ_W-1:0] line_free;
  logic [15:0] stream_avail;
  logic [15:0] stream_room;
  logic [WORD_W:0] stream_count;
  logic [WORD_W:0] to_line_end;
  logic [WORD_W-1:0] stream_wrap;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_AW-1:0] line_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stream_want;
  logic stream_issue;
  logic stream_starved;
  logic stream_idle_take;
  logic stream_attach;
  logic [RRING_W-1:0] attach_ring;
  logic [15:0] attach_next;
  logic line_back;
  line_read_t line_in;

  // Read data of the scan
  logic back_valid;
  logic [READ_W-1:0] back_read;
  logic back_error;
  logic [RSLOT_W-1:0] back_word;
  logic [RRING_W-1:0] back_ring;
  logic [AHEAD_W-1:0] back_position;
  logic back_cancel;

  // Lookup copy
  logic [RRING_W-1:0] snap_ring;
  logic [STREAM_W-1:0] snap_ci;
  logic [15:0] snap_free;
  logic [BASE_W-1:0] snap_base;
  logic [3:0] snap_size_log2;
  logic [3:0] snap_slot_log2;
  logic [CQ_W-1:0] snap_cq;
  logic snap_enable;
  logic snap_held;
  logic snap_streamed;
  logic [RSLOT_W-1:0] snap_slot;
  logic snap_stale;
  logic [15:0] look_ci;

  // Decision
  logic alloc_have;
  logic alloc_commit;
  logic alloc_starved;

  // Registers
  assign reg_hit   = regs.addr[AXIL_AW-1:11] == REG_RRING_BASE[AXIL_AW-1:11];
  assign reg_ring  = regs.addr[10:5];
  assign reg_field = field_e'(regs.addr[4:2]);
  assign reg_write = regs.wr_valid && reg_hit;
  assign cfg_write = reg_write && (reg_field == F_CFG);

  always_ff @(posedge clk) begin
    if (regs.rd_valid) begin
      rdata_q <= '0;
      if (reg_hit) begin
        unique case (reg_field)
          F_BASE_LO: rdata_q <= {base[reg_ring][31-BASE_LSB:0], BASE_LSB'(0)};
          F_BASE_HI: rdata_q <= base[reg_ring][BASE_W-1:32-BASE_LSB];
          F_CFG: begin
            rdata_q[3:0] <= size_log2[reg_ring];
            rdata_q[11:8] <= slot_log2[reg_ring];
            rdata_q[21:16] <= cq[reg_ring];
            rdata_q[31] <= enable[reg_ring];
          end
          F_PI: rdata_q[15:0] <= pi[reg_ring];
          F_CI: rdata_q[15:0] <= ci[reg_ring];
          default: ;
        endcase
      end
    end
  end

  assign regs.rdata = rdata_q;

  // Lookup. A send to the ring still being decided waits a cycle, so it sees CI after the commit,
  // and so does one whose ring is being written.
  assign look_ci = ci[look_ring];
  assign look_hold = (alloc_valid && snap_ring == look_ring) ||
      (reg_write && reg_ring == look_ring);

  always_ff @(posedge clk) begin
    if (look_go) begin
      snap_ring <= look_ring;
      snap_ci <= look_ci[STREAM_W-1:0];
      snap_free <= pi[look_ring] - look_ci;
      snap_base <= base[look_ring];
      snap_size_log2 <= size_log2[look_ring];
      snap_slot_log2 <= slot_log2[look_ring];
      snap_cq <= cq[look_ring];
      snap_enable <= enable[look_ring];
      snap_held <= held[look_ring][look_ci[AHEAD_W-1:0]];
      snap_streamed <= stream_on && stream_ring == look_ring && stream_held[look_ci[STREAM_W-1:0]];
      snap_slot <= held[look_ring][look_ci[AHEAD_W-1:0]] ?
          ahead_slot[look_ring][look_ci[AHEAD_W-1:0]] : stream_slot[look_ci[STREAM_W-1:0]];
    end
  end

  // A CFG write to a ring whose send waits for its decision turns the decision into a refusal
  always_ff @(posedge clk) begin
    if (!rst_n) snap_stale <= 1'b0;
    else if (look_go) snap_stale <= 1'b0;
    else if (cfg_write && reg_ring == snap_ring) snap_stale <= 1'b1;
  end

  // Decision
  assign alloc_have = snap_held || snap_streamed;
  assign alloc_fault = !snap_enable ||
      ((PLEN_W + 1)'(alloc_len) > ((PLEN_W + 1)'(1) << snap_slot_log2));
  assign alloc_ok = !alloc_fault && !snap_stale && alloc_have &&
      ((snap_free >= 16'd2) || ((snap_free == 16'd1) && alloc_at_epsn));
  assign alloc_slot = snap_slot & RSLOT_W'((32'd1 << snap_size_log2) - 1);
  assign alloc_addr = {snap_base, BASE_LSB'(0)} + (AXI_AW'(alloc_slot) << snap_slot_log2);
  assign alloc_cq = snap_cq;
  assign alloc_commit = alloc_valid && alloc_take && alloc_ok;
  assign alloc_starved = alloc_valid && alloc_take && !alloc_fault && !snap_stale &&
      !alloc_have && snap_free >= 16'd2;

  // Free slots for the reads of either kind
  always_comb begin
    read_free_found = 1'b0;
    read_free = '0;
    line_free_found = 1'b0;
    line_free = '0;
    for (int t = READS - 1; t >= 0; t--) begin
      if (!read_busy[t]) begin
        read_free_found = 1'b1;
        read_free = READ_W'(t);
      end
      if (!line_busy[t]) begin
        line_free_found = 1'b1;
        line_free = READ_W'(t);
      end
    end
  end

  // Scan, one entry per read
  assign scan_free = pi[scan] - ci[scan];
  assign scan_entry = ci[scan] + 16'(ahead[scan]);
  assign ar_room = !ar_valid_q || rd.ar_ready;
  assign scan_want = enable[scan] && (ahead[scan] < COUNT_W'(AHEAD)) &&
      (scan_free > 16'(ahead[scan])) && read_free_found && ar_room &&
      !(reg_write && reg_ring == scan) && !(stream_on && stream_ring == scan);
  assign entry_addr = {base[scan], BASE_LSB'(0)} +
      (AXI_AW'(1) << (5'(size_log2[scan]) + 5'(slot_log2[scan]))) +
      AXI_AW'({scan_entry & 16'((32'd1 << size_log2[scan]) - 1), 1'b0});

  // Stream, up to the end of the line, PI, or the buffer's room past CI
  always_comb begin
    stream_avail = pi[stream_ring] - stream_next;
    stream_room  = ci[stream_ring] + 16'(STREAM) - stream_next;
    to_line_end  = (WORD_W + 1)'(LINE_WORDS) - (WORD_W + 1)'(stream_next[WORD_W-1:0]);
    stream_count = to_line_end;
    if (stream_avail < 16'(stream_count)) stream_count = (WORD_W + 1)'(stream_avail);
    if (stream_room < 16'(stream_count)) stream_count = (WORD_W + 1)'(stream_room);
    stream_wrap = (size_log2[stream_ring] >= 4'(WORD_W)) ? WORD_W'(LINE_WORDS - 1) :
        WORD_W'((32'd1 << size_log2[stream_ring]) - 1);
  end

  assign line_addr = {base[stream_ring], BASE_LSB'(0)} +
      (AXI_AW'(1) << (5'(size_log2[stream_ring]) + 5'(slot_log2[stream_ring]))) +
      AXI_AW'({stream_next & 16'((32'd1 << size_log2[stream_ring]) - 1), 1'b0});
  // A read waits for room up to the end of its line, so that lines are read whole
  assign stream_want = stream_on && enable[stream_ring] && stream_count != '0 &&
      (stream_room >= 16'(to_line_end) || stream_room >= stream_avail) && line_free_found &&
      ar_room && !(reg_write && reg_ring == stream_ring);

  // The stream and the scan take turns at the read port
  assign stream_issue = stream_want && (!scan_want || turn_stream);
  assign scan_issue = scan_want && !stream_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan <= '0;
      ar_valid_q <= 1'b0;
      turn_stream <= 1'b0;
    end else begin
      scan <= scan + 1'b1;
      if (scan_issue || stream_issue) ar_valid_q <= 1'b1;
      else if (rd.ar_ready) ar_valid_q <= 1'b0;
      if (scan_issue || stream_issue) turn_stream <= scan_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_issue) begin
      rd.ar_addr <= {line_addr[AXI_AW-1:6], 6'b0};
      rd.ar_tag  <= CLIENT_TAG_W'({1'b1, line_free});
    end else if (scan_issue) begin
      rd.ar_addr <= {entry_addr[AXI_AW-1:6], 6'b0};
      rd.ar_tag  <= CLIENT_TAG_W'({1'b0, read_free});
    end
  end

  assign rd.ar_valid = ar_valid_q && rst_n;
  assign rd.ar_len = '0;

  // Read tables. Tag bit 2 marks a line read of the stream.
  assign line_back = rd.r_valid && rd.r_tag[READ_W];
  assign line_in = line_reads[rd.r_tag[READ_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= '0;
      line_busy <= '0;
    end else begin
      if (back_valid) read_busy[back_read] <= 1'b0;
      if (scan_issue) read_busy[read_free] <= 1'b1;
      if (line_back) line_busy[rd.r_tag[READ_W-1:0]] <= 1'b0;
      if (stream_issue) line_busy[line_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_issue) begin
      reads[read_free].ring <= scan;
      reads[read_free].position <= scan_entry[AHEAD_W-1:0];
      reads[read_free].word <= entry_addr[5:1];
      reads[read_free].cancel <= 1'b0;
    end
    for (int t = 0; t < READS; t++) begin
      if (cfg_write && read_busy[t] && reads[t].ring == reg_ring) reads[t].cancel <= 1'b1;
    end
  end

  // A CFG write to the stream's ring cancels its line reads, since a later stream may reuse the rows
  always_ff @(posedge clk) begin
    if (stream_issue) begin
      line_reads[line_free].row <= stream_next[STREAM_W-1:WORD_W];
      line_reads[line_free].first <= stream_next[WORD_W-1:0];
      line_reads[line_free].count <= stream_count;
      line_reads[line_free].wrap <= stream_wrap;
      line_reads[line_free].cancel <= 1'b0;
    end
    for (int t = 0; t < READS; t++) begin
      if (cfg_write && reg_ring == stream_ring) line_reads[t].cancel <= 1'b1;
    end
  end

  // Scan read data, one cycle to pick the word
  always_ff @(posedge clk) begin
    if (!rst_n) back_valid <= 1'b0;
    else back_valid <= rd.r_valid && !rd.r_tag[READ_W];
  end

  always_ff @(posedge clk) begin
    back_read  <= rd.r_tag[READ_W-1:0];
    back_error <= rd.r_resp[1];
    back_word  <= rd.r_data[{reads[rd.r_tag[READ_W-1:0]].word, 4'b0}+:RSLOT_W];
  end

  assign back_ring = reads[back_read].ring;
  assign back_position = reads[back_read].position;
  assign back_cancel = reads[back_read].cancel;

  // An idle stream goes to the ring of the next PI write or slot take. A busy one moves to a ring
  // that had to refuse a send for want of a slot read ahead, once its line reads are back, and the
  // slot numbers it held for the old ring are dropped. Entries up to CI + ahead stay with the scan.
  assign stream_starved = alloc_starved && !(stream_on && stream_ring == snap_ring);
  assign stream_idle_take = !stream_on && (alloc_commit ||
      (reg_write && reg_field == F_PI && enable[reg_ring]));
  assign attach_ring = (alloc_starved || alloc_commit) ? snap_ring : reg_ring;
  assign stream_attach = (stream_starved || stream_idle_take) && line_busy == '0 &&
      !(cfg_write && reg_ring == attach_ring);
  assign attach_next = ci[attach_ring] + 16'(ahead[attach_ring]) +
      16'(scan_issue && scan == attach_ring);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_on   <= 1'b0;
      stream_ring <= '0;
      stream_next <= '0;
      stream_held <= '0;
    end else begin
      if (stream_issue) stream_next <= stream_next + 16'(stream_count);

      if (line_back && !line_in.cancel && !rd.r_resp[1]) begin
        for (int w = 0; w < LINE_WORDS; w++) begin
          if (WORD_W'(w) >= line_in.first &&
              (WORD_W + 1)'(w) < (WORD_W + 1)'(line_in.first) + line_in.count)
            stream_held[{line_in.row, WORD_W'(w)}] <= 1'b1;
        end
      end

      if (alloc_commit && !snap_held && stream_ring == snap_ring)
        stream_held[snap_ci[STREAM_W-1:0]] <= 1'b0;

      if (line_back && !line_in.cancel && rd.r_resp[1]) stream_on <= 1'b0;

      if (stream_attach) begin
        stream_on   <= 1'b1;
        stream_ring <= attach_ring;
        stream_next <= attach_next;
        stream_held <= '0;
      end

      if (cfg_write && reg_ring == stream_ring) begin
        stream_on   <= 1'b0;
        stream_held <= '0;
      end
    end
  end

  // Word w of a row holds entry w of the line, or entry w mod 2^SIZE of a ring shorter than a line
  always_ff @(posedge clk) begin
    if (line_back) begin
      for (int w = 0; w < LINE_WORDS; w++) begin
        logic [WORD_W-1:0] source;
        source = WORD_W'(w) & line_in.wrap;
        if (WORD_W'(w) >= line_in.first &&
            (WORD_W + 1)'(w) < (WORD_W + 1)'(line_in.first) + line_in.count)
          stream_slot[{line_in.row, WORD_W'(w)}] <= rd.r_data[{source, 4'b0}+:RSLOT_W];
      end
    end
  end

  // Ring updates. A CFG write comes last, so it wins over a read coming back in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < N_RRINGS; r++) begin
        base[r] <= '0;
        size_log2[r] <= '0;
        slot_log2[r] <= SLOT_LOG2_MIN;
        cq[r] <= '0;
        pi[r] <= '0;
        ci[r] <= '0;
        ahead[r] <= '0;
        held[r] <= '0;
      end
      enable <= '0;
    end else begin
      if (scan_issue) ahead[scan] <= ahead[scan] + 1'b1;

      if (back_valid && !back_cancel) begin
        if (back_error) enable[back_ring] <= 1'b0;
        else held[back_ring][back_position] <= 1'b1;
      end

      if (line_back && !line_in.cancel && rd.r_resp[1]) enable[stream_ring] <= 1'b0;

      if (alloc_commit) begin
        ci[snap_ring] <= ci[snap_ring] + 1'b1;
        if (snap_held) begin
          held[snap_ring][snap_ci[AHEAD_W-1:0]] <= 1'b0;
          ahead[snap_ring] <= ahead[snap_ring] - 1'b1 + COUNT_W'(scan_issue && scan == snap_ring);
        end
      end

      if (reg_write) begin
        unique case (reg_field)
          F_BASE_LO: base[reg_ring][31-BASE_LSB:0] <= regs.wdata[31:BASE_LSB];
          F_BASE_HI: base[reg_ring][BASE_W-1:32-BASE_LSB] <= regs.wdata;
          F_CFG: begin
            size_log2[reg_ring] <= regs.wdata[3:0];
            if (regs.wdata[11:8] < SLOT_LOG2_MIN) slot_log2[reg_ring] <= SLOT_LOG2_MIN;
            else if (regs.wdata[11:8] > SLOT_LOG2_MAX) slot_log2[reg_ring] <= SLOT_LOG2_MAX;
            else slot_log2[reg_ring] <= regs.wdata[11:8];
            cq[reg_ring] <= regs.wdata[21:16];
            enable[reg_ring] <= regs.wdata[31];
            pi[reg_ring] <= '0;
            ci[reg_ring] <= '0;
            ahead[reg_ring] <= '0;
            held[reg_ring] <= '0;
          end
          F_PI: pi[reg_ring] <= regs.wdata[15:0];
          default: ;
        endcase
      end
    end
  end

  // A read cancelled by a CFG write must not land, because a newer read of the same position may
  // already be back
  always_ff @(posedge clk) begin
    if (back_valid && !back_error && !back_cancel)
      ahead_slot[back_ring][back_position] <= back_word;
  end

endmodule
