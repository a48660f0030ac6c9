// Start pipeline of the responder and its resp_psn RAM, one per cache entry. A start record reads
// resp_psn in its first stage and reserves the response's PSNs in the second. RAM writes leave
// from a register one cycle later, so a start of the same connection one or two cycles earlier is
// bypassed. A gather takes the read port for its fixed latency, and a fill that meets a
// reservation write waits in a register.
module qh_resp_start
  import qh_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input qh_cfg_t cfg,

    input  logic                   start_valid,
    output logic                   start_ready,
    input  logic [RSP_ENTRY_W-1:0] start_entry,

    input qh_rsp_flops_t entries[RSP_ENTRIES],

    qh_ctx_fill_if.resp fill,

    // Reserved response, one cycle after the reservation
    output logic                   done_valid,
    output logic [RSP_ENTRY_W-1:0] done_entry,
    output logic                   done_drop,
    output logic [      PSN_W-1:0] done_first,
    output logic [      PSN_W-1:0] done_last,
    output logic [            3:0] done_plog2
);

  localparam int unsigned NPKTS_W = RSP_LEN_W + 1;

  logic                   first_valid;
  logic [RSP_ENTRY_W-1:0] first_entry;
  logic [  CTX_IDX_W-1:0] first_idx;
  logic                   first_go;

  logic                   second_valid;
  logic [RSP_ENTRY_W-1:0] second_entry;
  logic [  CTX_IDX_W-1:0] second_idx;

  logic                   bypass_valid;
  logic [  CTX_IDX_W-1:0] bypass_idx;
  logic [      PSN_W-1:0] bypass_psn;
  logic                   older_valid;
  logic [  CTX_IDX_W-1:0] older_idx;
  logic [      PSN_W-1:0] older_psn;

  logic                   fill_hold;
  logic [  CTX_IDX_W-1:0] fill_hold_idx;
  logic [      PSN_W-1:0] fill_hold_psn;

  logic [  CTX_IDX_W-1:0] rd_addr;
  logic [      PSN_W-1:0] rd_data;
  logic                   wr_next;
  logic [  CTX_IDX_W-1:0] wr_next_addr;
  logic [      PSN_W-1:0] wr_next_data;
  logic                   wr_en;
  logic [  CTX_IDX_W-1:0] wr_addr;
  logic [      PSN_W-1:0] wr_data;

  logic                   gather_pending;
  logic [      PSN_W-1:0] resp_psn;
  logic [      PSN_W-1:0] npkts;
  logic                   reserve;
  logic                   second_drop;
  logic [            3:0] plog2;

  // Stage 1: read resp_psn unless a gather, a fill or a held fill needs the ports
  assign first_go = first_valid && !fill.gather_valid && !fill.fill_valid && !fill_hold;
  assign start_ready = !first_valid || first_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      first_entry  <= '0;
      first_idx    <= '0;
      second_valid <= 1'b0;
      second_entry <= '0;
      second_idx   <= '0;
    end else begin
      if (start_ready) begin
        first_valid <= start_valid;
        first_entry <= start_entry;
        first_idx   <= entries[start_entry].idx;
      end
      second_valid <= first_go;
      second_entry <= first_entry;
      second_idx   <= first_idx;
    end
  end

  // The RAM is read in every cycle, so that its address is the one mux behind registers
  assign rd_addr = fill.gather_valid ? fill.gather_idx : first_idx;

  // Stage 2: reserve max(1, ceil(length / P)) PSNs for a read, one for an atomic
  assign plog2 = cfg.max_payload_log2;
  assign second_drop = entries[second_entry].drain;
  assign reserve = second_valid && !second_drop;
  assign resp_psn = (bypass_valid && (bypass_idx == second_idx)) ? bypass_psn :
      (older_valid && (older_idx == second_idx)) ? older_psn : rd_data;

  always_comb begin
    logic [NPKTS_W-1:0] rounded;
    rounded = (NPKTS_W'(entries[second_entry].length) + (NPKTS_W'(1) << plog2) - 1'b1) >> plog2;
    if (entries[second_entry].kind != RSP_READ || rounded == '0) npkts = PSN_W'(1);
    else npkts = PSN_W'(rounded);
  end

  // Writes: reservation first, then a held fill, then a new fill
  always_comb begin
    wr_next      = 1'b0;
    wr_next_addr = '0;
    wr_next_data = '0;
    if (reserve) begin
      wr_next      = 1'b1;
      wr_next_addr = second_idx;
      wr_next_data = resp_psn + npkts;
    end else if (fill_hold) begin
      wr_next      = 1'b1;
      wr_next_addr = fill_hold_idx;
      wr_next_data = fill_hold_psn;
    end else if (fill.fill_valid) begin
      wr_next      = 1'b1;
      wr_next_addr = fill.fill_idx;
      wr_next_data = fill.fill_rec.rsp.resp_psn;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_hold <= 1'b0;
      fill_hold_idx <= '0;
      fill_hold_psn <= '0;
      bypass_valid <= 1'b0;
      bypass_idx <= '0;
      bypass_psn <= '0;
      older_valid <= 1'b0;
      older_idx <= '0;
      older_psn <= '0;
      wr_en <= 1'b0;
      wr_addr <= '0;
      wr_data <= '0;
      gather_pending <= 1'b0;
      fill.gather_rsp <= '0;
      done_valid <= 1'b0;
      done_entry <= '0;
      done_drop <= 1'b0;
      done_first <= '0;
      done_last <= '0;
      done_plog2 <= '0;
    end else begin
      // A fill that meets a reservation write or a held fill waits one cycle
      if (fill.fill_valid && (reserve || fill_hold)) begin
        fill_hold <= 1'b1;
        fill_hold_idx <= fill.fill_idx;
        fill_hold_psn <= fill.fill_rec.rsp.resp_psn;
      end else if (fill_hold && !reserve) begin
        fill_hold <= 1'b0;
      end

      bypass_valid <= reserve;
      bypass_idx <= second_idx;
      bypass_psn <= resp_psn + npkts;
      older_valid <= bypass_valid;
      older_idx <= bypass_idx;
      older_psn <= bypass_psn;

      wr_en <= wr_next;
      wr_addr <= wr_next_addr;
      wr_data <= wr_next_data;

      gather_pending <= fill.gather_valid;
      if (gather_pending) begin
        fill.gather_rsp <= '0;
        fill.gather_rsp.resp_psn <= rd_data;
      end

      done_valid <= second_valid;
      done_entry <= second_entry;
      done_drop  <= second_drop;
      done_first <= resp_psn;
      done_last  <= resp_psn + npkts - 1'b1;
      done_plog2 <= plog2;
    end
  end

  assign fill.rsp_dirty = reserve;
  assign fill.rsp_dirty_idx = second_idx;

  qh_ram_1r1w #(
      .WIDTH(PSN_W),
      .DEPTH(CTX_ENTRIES)
  ) u_resp_psn (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

endmodule
