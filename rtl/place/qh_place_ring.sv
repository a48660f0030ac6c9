// Receive rings for sends. Each ring keeps its registers in flops and up to four slot numbers read
// ahead from its free list in host memory. A scan visits one ring per cycle and reads the next
// free list entry when the ring has room for it, so a send that reaches placement is decided in
// one cycle from flops: it takes the slot at CI, or is refused for a fault or for want of a slot.
module qh_place_ring
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    qh_regbus_if.unit   regs,
    qh_axi_rd_if.client rd,

    // Slot request of the send at the head of placement
    input  logic               alloc_valid,
    input  logic [RRING_W-1:0] alloc_ring,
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

  // Read-ahead
  logic [RRING_W-1:0] scan;
  logic [15:0] scan_entry;
  logic [15:0] scan_free;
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

  // Read data
  logic back_valid;
  logic [READ_W-1:0] back_read;
  logic back_error;
  logic [RSLOT_W-1:0] back_word;
  logic [RRING_W-1:0] back_ring;
  logic [AHEAD_W-1:0] back_position;
  logic back_cancel;

  // Allocation
  logic [15:0] alloc_free;
  logic [AHEAD_W-1:0] alloc_position;
  logic alloc_commit;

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

  // Allocation, decided from flops in the cycle the send is at the head
  assign alloc_free = pi[alloc_ring] - ci[alloc_ring];
  assign alloc_position = ci[alloc_ring][AHEAD_W-1:0];
  assign alloc_fault = !enable[alloc_ring] ||
      ((PLEN_W + 1)'(alloc_len) > ((PLEN_W + 1)'(1) << slot_log2[alloc_ring]));
  assign alloc_ok = !alloc_fault && held[alloc_ring][alloc_position] &&
      ((alloc_free >= 16'd2) || ((alloc_free == 16'd1) && alloc_at_epsn));
  assign alloc_slot = ahead_slot[alloc_ring][alloc_position] &
      RSLOT_W'((32'd1 << size_log2[alloc_ring]) - 1);
  assign alloc_addr = {base[alloc_ring], BASE_LSB'(0)} +
      (AXI_AW'(alloc_slot) << slot_log2[alloc_ring]);
  assign alloc_cq = cq[alloc_ring];
  assign alloc_commit = alloc_valid && alloc_take && alloc_ok;

  // Read-ahead scan
  always_comb begin
    read_free_found = 1'b0;
    read_free = '0;
    for (int t = READS - 1; t >= 0; t--) begin
      if (!read_busy[t]) begin
        read_free_found = 1'b1;
        read_free = READ_W'(t);
      end
    end
  end

  assign scan_free = pi[scan] - ci[scan];
  assign scan_entry = ci[scan] + 16'(ahead[scan]);
  assign ar_room = !ar_valid_q || rd.ar_ready;
  assign scan_issue = enable[scan] && (ahead[scan] < COUNT_W'(AHEAD)) &&
      (scan_free > 16'(ahead[scan])) && read_free_found && ar_room &&
      !(reg_write && reg_ring == scan);
  assign entry_addr = {base[scan], BASE_LSB'(0)} +
      (AXI_AW'(1) << (5'(size_log2[scan]) + 5'(slot_log2[scan]))) +
      AXI_AW'({scan_entry & 16'((32'd1 << size_log2[scan]) - 1), 1'b0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan <= '0;
      ar_valid_q <= 1'b0;
    end else begin
      scan <= scan + 1'b1;
      if (scan_issue) ar_valid_q <= 1'b1;
      else if (rd.ar_ready) ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_issue) begin
      rd.ar_addr <= {entry_addr[AXI_AW-1:6], 6'b0};
      rd.ar_tag  <= CLIENT_TAG_W'(read_free);
    end
  end

  assign rd.ar_valid = ar_valid_q && rst_n;
  assign rd.ar_len   = '0;

  // Read table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= '0;
    end else begin
      if (back_valid) read_busy[back_read] <= 1'b0;
      if (scan_issue) read_busy[read_free] <= 1'b1;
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

  // Read data, one cycle to pick the word
  always_ff @(posedge clk) begin
    if (!rst_n) back_valid <= 1'b0;
    else back_valid <= rd.r_valid;
  end

  always_ff @(posedge clk) begin
    back_read  <= rd.r_tag[READ_W-1:0];
    back_error <= rd.r_resp[1];
    back_word  <= rd.r_data[{reads[rd.r_tag[READ_W-1:0]].word, 4'b0}+:RSLOT_W];
  end

  assign back_ring = reads[back_read].ring;
  assign back_position = reads[back_read].position;
  assign back_cancel = reads[back_read].cancel;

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

      if (alloc_commit) begin
        ci[alloc_ring] <= ci[alloc_ring] + 1'b1;
        held[alloc_ring][alloc_position] <= 1'b0;
        ahead[alloc_ring] <= ahead[alloc_ring] - 1'b1 + COUNT_W'(scan_issue && scan == alloc_ring);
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
