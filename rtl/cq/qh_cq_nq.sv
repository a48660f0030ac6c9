// Notification queues. An armed CQ whose PI has moved sends us its number, and we write it as an
// 8-byte entry into its NQ's ring with the phase bit of the current pass. Entries retire in issue
// order after their B responses and are coalesced per NQ into one interrupt write, by count
// (THRESH) and by timer (TIMER). The timer is checked on each retire and by a scan that visits
// one NQ per cycle, so no cycle looks at all 32 queues.
module qh_cq_nq
  import qh_pkg::*;
#(
    parameter  int unsigned N_FLIGHT = 8,
    localparam int unsigned FLIGHT_W = $clog2(N_FLIGHT),
    localparam int unsigned LINE_W   = AXI_AW - 6
) (
    input logic clk,
    input logic rst_n,

    // Armed CQs whose PI moved
    input  logic            notify_valid,
    output logic            notify_ready,
    input  logic [CQ_W-1:0] notify_cq,
    input  logic [NQ_W-1:0] notify_nq,

    // Entry writes and their responses
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic    [  LINE_W-1:0] out_line,
    output logic    [         2:0] out_lane,
    output logic    [FLIGHT_W-1:0] out_tag,
    output qh_nqe_t                out_nqe,
    input  logic                   b_valid,
    input  logic    [FLIGHT_W-1:0] b_tag,

    // Registers of the NQ range, read data the next cycle
    input  logic            reg_wr,
    input  logic            reg_rd,
    input  logic [NQ_W-1:0] reg_nq,
    input  logic [     5:0] reg_offset,
    input  logic [    31:0] reg_wdata,
    output logic [    31:0] reg_rdata,

           qh_irq_if.source irq,
    output logic            overflow
);

  localparam int unsigned IDX_W = 16;
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned MAX_SIZE_LOG2 = 15;
  localparam int unsigned OVF_W = 16;
  localparam int unsigned BASE_W = AXI_AW - 3;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TIME_W = COUNT_W + 1;
  localparam int unsigned NOTIFY_DEPTH = 4;

  // Ring and interrupt state, one row per NQ
  logic [BASE_W-1:0] base[N_NQS];
  logic [SIZE_W-1:0] size_log2[N_NQS];
  logic [IDX_W-1:0] pi[N_NQS];
  logic [IDX_W-1:0] alloc[N_NQS];
  logic [IDX_W-1:0] ci[N_NQS];
  logic [AXI_AW-1:0] int_addr[N_NQS];
  logic [31:0] int_data[N_NQS];
  logic [COUNT_W-1:0] thresh[N_NQS];
  logic [COUNT_W-1:0] timer[N_NQS];
  logic [OVF_W-1:0] ovf[N_NQS];
  logic [N_NQS-1:0] ovf_flag;

  // Coalescing state
  logic [N_NQS-1:0] armed;
  logic [N_NQS-1:0] queued;
  logic [N_NQS-1:0] expired;
  logic [COUNT_W-1:0] pending[N_NQS];
  logic [TIME_W-1:0] start[N_NQS];
  logic [TIME_W-1:0] now;

  // Issue stage
  logic a_valid;
  logic [CQ_W-1:0] a_cq;
  logic [NQ_W-1:0] a_nq;
  logic [SIZE_W-1:0] a_size;
  logic [IDX_W-1:0] a_alloc;
  logic [IDX_W-1:0] a_used;
  logic [IDX_W:0] a_entries;
  logic a_full;
  logic a_go;
  logic a_issue;
  logic a_drop;

  // Address stage
  logic o_valid;
  logic [BASE_W-1:0] o_base;
  logic [IDX_W-1:0] o_slot;
  logic [BASE_W-1:0] o_addr;

  // In-flight table
  logic flight_room;
  logic [FLIGHT_W-1:0] flight_tail;
  logic retire;
  logic [NQ_W-1:0] retire_nq;

  // Retire check
  logic [COUNT_W-1:0] r_pending;
  logic [COUNT_W-1:0] r_next;
  logic r_count_met;
  logic r_timer_met;
  logic r_expire;
  logic r_fire;

  // Scan
  logic [NQ_W-1:0] scan_nq;
  logic [COUNT_W-1:0] s_pending;
  logic s_expire;
  logic s_visit;
  logic s_count_met;
  logic s_fire;

  // Interrupt queue and output
  logic fire;
  logic [NQ_W-1:0] fire_nq;
  logic int_valid;
  logic int_take;
  logic [NQ_W-1:0] int_nq;

  function automatic logic [COUNT_W-1:0] threshold(input logic [COUNT_W-1:0] value);
    return (value == '0) ? COUNT_W'(1) : value;
  endfunction

  // Notification queue
  /* verilator lint_off PINCONNECTEMPTY */
  qh_fifo #(
      .WIDTH(CQ_W + NQ_W),
      .DEPTH(NOTIFY_DEPTH)
  ) u_notify (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (notify_valid),
      .in_ready (notify_ready),
      .in_data  ({notify_cq, notify_nq}),
      .out_valid(a_valid),
      .out_ready(a_go),
      .out_data ({a_cq, a_nq}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Space check, alloc counts entries issued so slots in flight are never reused
  assign a_size = size_log2[a_nq];
  assign a_alloc = alloc[a_nq];
  assign a_used = a_alloc - ci[a_nq];
  assign a_entries = (IDX_W + 1)'(1) << a_size;
  assign a_full = (a_size == '0) || ({1'b0, a_used} >= a_entries);
  assign a_go = a_valid && (a_full || (flight_room && (!o_valid || out_ready)));
  assign a_issue = a_go && !a_full;
  assign a_drop = a_go && a_full;
  assign overflow = a_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) o_valid <= 1'b0;
    else if (!o_valid || out_ready) o_valid <= a_issue;
  end

  always_ff @(posedge clk) begin
    if (a_issue) begin
      o_base <= base[a_nq];
      o_slot <= a_alloc & IDX_W'((32'd1 << a_size) - 1);
      out_tag <= flight_tail;
      out_nqe.phase <= !a_alloc[a_size];
      out_nqe.reserved <= '0;
      out_nqe.cq <= a_cq;
    end
  end

  // Address stage, in 8-byte units
  assign o_addr = o_base + BASE_W'(o_slot);
  assign out_valid = o_valid;
  assign out_line = o_addr[BASE_W-1:3];
  assign out_lane = o_addr[2:0];

  // In-flight table, retired in issue order
  /* verilator lint_off PINCONNECTEMPTY */
  qh_cq_retire #(
      .DEPTH(N_FLIGHT),
      .WIDTH(NQ_W)
  ) u_flight (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (a_issue),
      .issue_room  (flight_room),
      .issue_slot  (flight_tail),
      .issue_data  (a_nq),
      .done_valid  (b_valid),
      .done_slot   (b_tag),
      .retire_valid(retire),
      .retire_ready(1'b1),
      .retire_slot (),
      .retire_data (retire_nq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cycle count for the timers
  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // A retiring entry counts towards its NQ and may fire it at once
  assign r_pending = pending[retire_nq];
  assign r_next = (r_pending == '1) ? r_pending : r_pending + 1'b1;
  assign r_count_met = r_next >= threshold(thresh[retire_nq]);
  assign r_timer_met = (timer[retire_nq] != '0) && (r_pending != '0) &&
      ((now - start[retire_nq]) >= TIME_W'(timer[retire_nq]));
  assign r_expire = expired[retire_nq] || r_timer_met;
  assign r_fire = retire && armed[retire_nq] && !queued[retire_nq] && (r_count_met || r_expire);

  // The scan skips the retiring NQ and holds its own fire while a retire fires, so that at most
  // one NQ is queued per cycle. A held fire comes back on the next visit, 32 cycles later.
  assign s_pending = pending[scan_nq];
  assign s_visit = !(retire && retire_nq == scan_nq);
  assign s_count_met = s_pending >= threshold(thresh[scan_nq]);
  assign s_expire = (timer[scan_nq] != '0) && (s_pending != '0) &&
      ((now - start[scan_nq]) >= TIME_W'(timer[scan_nq]));
  assign s_fire = s_visit && !r_fire && armed[scan_nq] && !queued[scan_nq] && (s_pending != '0) &&
      (s_count_met || expired[scan_nq] || s_expire);

  assign fire = r_fire || s_fire;
  assign fire_nq = r_fire ? retire_nq : scan_nq;

  always_ff @(posedge clk) begin
    if (!rst_n) scan_nq <= '0;
    else scan_nq <= scan_nq + 1'b1;
  end

  // Each NQ is queued at most once, so the queue never fills
  /* verilator lint_off PINCONNECTEMPTY */
  qh_fifo #(
      .WIDTH(NQ_W),
      .DEPTH(N_NQS)
  ) u_int_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire),
      .in_ready (),
      .in_data  (fire_nq),
      .out_valid(int_valid),
      .out_ready(int_take),
      .out_data (int_nq),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Interrupt write request, the address and data are taken when the NQ leaves the queue
  assign int_take = int_valid && (!irq.valid || irq.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) irq.valid <= 1'b0;
    else if (!irq.valid || irq.ready) irq.valid <= int_valid;
  end

  always_ff @(posedge clk) begin
    if (int_take) begin
      irq.addr <= int_addr[int_nq];
      irq.data <= int_data[int_nq];
    end
  end

  // Ring and coalescing updates. A register write to the same NQ in the same cycle wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned n = 0; n < N_NQS; n++) begin
        base[n] <= '0;
        size_log2[n] <= '0;
        pi[n] <= '0;
        alloc[n] <= '0;
        ci[n] <= '0;
        int_addr[n] <= '0;
        int_data[n] <= '0;
        thresh[n] <= COUNT_W'(NQ_THRESH_RESET);
        timer[n] <= '0;
        ovf[n] <= '0;
        pending[n] <= '0;
        start[n] <= '0;
      end
      ovf_flag <= '0;
      armed <= '1;
      queued <= '0;
      expired <= '0;
    end else begin
      if (a_issue) alloc[a_nq] <= a_alloc + 1'b1;
      if (a_drop) begin
        ovf[a_nq] <= ovf[a_nq] + 1'b1;
        ovf_flag[a_nq] <= 1'b1;
      end

      // Retire
      if (retire) begin
        pi[retire_nq] <= pi[retire_nq] + 1'b1;
        if (r_pending == '0) start[retire_nq] <= now;
        pending[retire_nq] <= r_next;
        if (r_expire) expired[retire_nq] <= 1'b1;
      end

      // Scan
      if (s_visit && s_expire) expired[scan_nq] <= 1'b1;

      // Fire covers every retired entry so far
      if (fire) begin
        armed[fire_nq]   <= 1'b0;
        queued[fire_nq]  <= 1'b1;
        expired[fire_nq] <= 1'b0;
        pending[fire_nq] <= '0;
      end
      if (int_take) queued[int_nq] <= 1'b0;

      if (reg_wr) begin
        case (reg_offset)
          6'(NQ_BASE_LO_OFF): base[reg_nq][28:0] <= reg_wdata[31:3];
          6'(NQ_BASE_HI_OFF): base[reg_nq][BASE_W-1:29] <= reg_wdata;
          6'(NQ_SIZE_OFF): begin
            size_log2[reg_nq] <= (reg_wdata > 32'(MAX_SIZE_LOG2)) ? SIZE_W'(MAX_SIZE_LOG2) :
                reg_wdata[SIZE_W-1:0];
            pi[reg_nq] <= '0;
            alloc[reg_nq] <= '0;
            ci[reg_nq] <= '0;
            pending[reg_nq] <= '0;
            expired[reg_nq] <= 1'b0;
            armed[reg_nq] <= 1'b1;
          end
          6'(NQ_CI_OFF): begin
            ci[reg_nq] <= reg_wdata[IDX_W-1:0];
            if (reg_wdata[NQ_CI_ARM]) armed[reg_nq] <= 1'b1;
          end
          6'(NQ_INT_ADDR_LO_OFF): int_addr[reg_nq][31:0] <= reg_wdata;
          6'(NQ_INT_ADDR_HI_OFF): int_addr[reg_nq][63:32] <= reg_wdata;
          6'(NQ_INT_DATA_OFF): int_data[reg_nq] <= reg_wdata;
          6'(NQ_THRESH_OFF): thresh[reg_nq] <= reg_wdata[COUNT_W-1:0];
          6'(NQ_TIMER_OFF): timer[reg_nq] <= reg_wdata[COUNT_W-1:0];
          6'(NQ_OVF_OFF): begin
            ovf[reg_nq] <= '0;
            ovf_flag[reg_nq] <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // Register reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_rdata <= '0;
    end else if (reg_rd) begin
      case (reg_offset)
        6'(NQ_BASE_LO_OFF): reg_rdata <= {base[reg_nq][28:0], 3'd0};
        6'(NQ_BASE_HI_OFF): reg_rdata <= base[reg_nq][BASE_W-1:29];
        6'(NQ_SIZE_OFF): reg_rdata <= 32'(size_log2[reg_nq]);
        6'(NQ_PI_OFF): reg_rdata <= 32'(pi[reg_nq]);
        6'(NQ_CI_OFF): reg_rdata <= {armed[reg_nq], 15'd0, ci[reg_nq]};
        6'(NQ_INT_ADDR_LO_OFF): reg_rdata <= int_addr[reg_nq][31:0];
        6'(NQ_INT_ADDR_HI_OFF): reg_rdata <= int_addr[reg_nq][63:32];
        6'(NQ_INT_DATA_OFF): reg_rdata <= int_data[reg_nq];
        6'(NQ_THRESH_OFF): reg_rdata <= 32'(thresh[reg_nq]);
        6'(NQ_TIMER_OFF): reg_rdata <= 32'(timer[reg_nq]);
        6'(NQ_OVF_OFF): reg_rdata <= {ovf_flag[reg_nq], 15'd0, ovf[reg_nq]};
        default: reg_rdata <= '0;
      endcase
    end
  end

endmodule
