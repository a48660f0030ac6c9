// Account of the transmit slots and staging chunks of one node, printed at the end of
// tx_throughput and of any run with +stage_account
module qh_tb_stage_account
  import qh_pkg::*;
  import qh_tx_pkg::*;
#(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic       [SLOTS-1:0][        2:0] state,
    input logic       [SLOTS-1:0][NCHUNK_W-1:0] chunk_count,
    input qh_tx_pkt_t                          pkt_table  [SLOTS],
    input logic       [SLOTS-1:0][  PLEN_W-1:0] xoff,
    input logic       [SLOTS-1:0]              held,
    input logic       [SLOTS-1:0]              xlate_busy,
    input logic       [SLOTS-1:0]              behind,
    input logic       [SLOTS-1:0]              go,
    input logic       [SLOTS-1:0]              alloc_cand,
    input logic       [ CHUNK_W-1:0]           free_count,
    input logic                                claiming,
    input logic                                claim_take,
    input logic       [NCHUNK_W-1:0]           claim_k,
    input logic       [ N_PATHS-1:0]           s_valid
);

  // Slot states as qh_tx_slots numbers them
  localparam int S_FREE = 0;
  localparam int S_ALLOC = 1;
  localparam int S_CLAIM = 2;
  localparam int S_FETCH = 3;
  localparam int S_READY = 4;
  localparam int S_LAUNCH = 5;

  typedef enum int {
    C_FREE,
    C_CLAIM,
    C_XLATE,
    C_DATA,
    C_BEHIND,
    C_WAIT,
    C_LAUNCH,
    C_KINDS
  } chunk_kind_e;

  string chunk_name[C_KINDS] = '{
      "free",
      "claimed by the packet claiming",
      "packet reading, a piece not yet translated",
      "packet reading, all pieces translated",
      "packet ready, behind an earlier one of its message",
      "packet ready, not behind",
      "packet launched, not yet read out"
  };

  typedef enum int {
    P_ALLOC,
    P_CLAIM,
    P_FETCH,
    P_READY,
    P_KINDS
  } phase_e;

  string phase_name[P_KINDS] = '{
      "fill (slot filled to claim start)",
      "claim (claim start to last chunk)",
      "read (last chunk to ready)",
      "ready (ready to launch)"
  };

  bit enabled;
  bit seen;
  longint unsigned span;
  longint unsigned chunk_sum[C_KINDS];
  longint unsigned claim_cycles;
  longint unsigned claim_stalled;
  longint unsigned claim_idle_waiting;
  longint unsigned slots_used_sum;
  longint unsigned phase_sum[P_KINDS];
  longint unsigned phase_count[P_KINDS];
  longint unsigned entered[SLOTS];
  int last_state[SLOTS];

  initial begin
    string name;
    enabled = NODE == 0 &&
        ($test$plusargs("stage_account") ||
         ($value$plusargs("test=%s", name) && name == "tx_throughput"));
    seen = 0;
    span = 0;
    for (int i = 0; i < SLOTS; i++) last_state[i] = S_FREE;
  end

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (!seen && (s_valid != '0)) seen = 1;
      if (seen) begin
        int used;
        int counted;
        span++;
        chunk_sum[C_FREE] += longint'(free_count);
        counted = int'(free_count);
        used = 0;
        if (claiming) begin
          chunk_sum[C_CLAIM] += longint'(claim_k);
          counted += int'(claim_k);
        end
        for (int i = 0; i < SLOTS; i++) begin
          chunk_kind_e k;
          int s;
          s = int'(state[i]);
          if (s != S_FREE) used++;
          if (s == S_FETCH || s == S_READY) begin
            if (s == S_READY) k = behind[i] ? C_BEHIND : C_WAIT;
            else if (xlate_busy[i] || held[i] || (xoff[i] != pkt_table[i].len)) k = C_XLATE;
            else k = C_DATA;
            chunk_sum[k] += longint'(chunk_count[i]);
            counted += int'(chunk_count[i]);
          end
        end
        chunk_sum[C_LAUNCH] += longint'(STAGE_CHUNKS - counted);
        slots_used_sum += longint'(used);

        if (claiming) begin
          claim_cycles++;
          if (!claim_take) claim_stalled++;
        end else if (alloc_cand != '0) begin
          claim_idle_waiting++;
        end
      end

      // Time each packet spends between the phases of its slot
      for (int i = 0; i < SLOTS; i++) begin
        int s;
        s = int'(state[i]);
        if (s != last_state[i]) begin
          if (last_state[i] == S_ALLOC && s == S_CLAIM) begin
            phase_sum[P_ALLOC] += span - entered[i];
            phase_count[P_ALLOC]++;
          end
          if (last_state[i] == S_CLAIM) begin
            phase_sum[P_CLAIM] += span - entered[i];
            phase_count[P_CLAIM]++;
          end
          if (last_state[i] == S_FETCH) begin
            phase_sum[P_FETCH] += span - entered[i];
            phase_count[P_FETCH]++;
          end
          if (last_state[i] == S_READY && s == S_LAUNCH) begin
            phase_sum[P_READY] += span - entered[i];
            phase_count[P_READY]++;
          end
          entered[i] = span;
          last_state[i] = s;
        end
      end
    end
  end

  always @(qh_tb_pkg::account_report) begin
    if (enabled && seen) begin
      $display("stage account node %0d: %0d cycles from the first frame", NODE, span);
      $display("  staging chunks on average (of %0d)", STAGE_CHUNKS);
      for (int k = 0; k < C_KINDS; k++)
        $display("    %-52s %6.1f", chunk_name[k], real'(chunk_sum[k]) / real'(span));
      $display("  slots in use on average %.1f of %0d", real'(slots_used_sum) / real'(span), SLOTS);
      $display("  claim busy %.1f %% of cycles, stalled at the reserve %.1f %%, idle with a packet waiting %.1f %%",
               100.0 * real'(claim_cycles) / real'(span),
               100.0 * real'(claim_stalled) / real'(span),
               100.0 * real'(claim_idle_waiting) / real'(span));
      $display("  mean cycles per packet in each phase");
      for (int p = 0; p < P_KINDS; p++)
        $display("    %-52s %6.1f over %0d", phase_name[p],
                 phase_count[p] != 0 ? real'(phase_sum[p]) / real'(phase_count[p]) : 0.0,
                 phase_count[p]);
    end
  end

endmodule

bind qh_tb_node qh_tb_stage_account #(
    .NODE(NODE)
) u_stage_account (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (u_dut.u_tx.u_slots.state),
    .chunk_count(u_dut.u_tx.u_stage.chunk_count),
    .pkt_table  (u_dut.u_tx.pkt_table),
    .xoff       (u_dut.u_tx.u_slots.xoff),
    .held       (u_dut.u_tx.u_slots.held),
    .xlate_busy (u_dut.u_tx.u_slots.xlate_busy_q),
    .behind     (u_dut.u_tx.u_slots.behind_vec),
    .go         (u_dut.u_tx.u_slots.go_vec),
    .alloc_cand (u_dut.u_tx.u_slots.alloc_vec),
    .free_count (u_dut.u_tx.u_stage.free_count),
    .claiming   (u_dut.u_tx.u_stage.claiming),
    .claim_take (u_dut.u_tx.u_stage.claim_take),
    .claim_k    (u_dut.u_tx.u_stage.claim_k),
    .s_valid    (u_dut.txpath.s_valid)
);
