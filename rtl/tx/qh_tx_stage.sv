// Staging buffer of qh_tx: 144 chunks of 256 bytes in two banks of 512-bit words, even and odd
// packet words in separate banks so that one realigned beat can write both words it touches in
// the same cycle. Packets claim chunks one at a time, and a burst is issued only once the chunks
// it lands in are claimed. While a resend waits to claim, the packet claiming stops four chunks
// short of empty, so the resend can issue its first burst at once. A chunk is freed as soon as its
// last word has been read out.
module qh_tx_stage
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] max_payload_log2,

    // Chunk claim
    input  logic                alloc_valid,
    output logic                alloc_ready,
    input  logic [  SLOT_W-1:0] alloc_slot,
    input  logic [NCHUNK_W-1:0] alloc_chunks,
    input  logic                alloc_rtx,
    output logic                claim_done,
    output logic [  SLOT_W-1:0] claim_done_slot,
    output logic                claim_active,
    output logic [NCHUNK_W-1:0] claim_count,

    // Realigned payload
    input logic              wr_valid,
    input logic [SLOT_W-1:0] wr_slot,
    input logic [PAIR_W-1:0] wr_even_pair,
    input logic [AXI_SW-1:0] wr_even_be,
    input logic [PAIR_W-1:0] wr_odd_pair,
    input logic [AXI_SW-1:0] wr_odd_be,
    input logic [AXI_DW-1:0] wr_data,

    // Frame reads, data two cycles later
    input  logic              rd_valid,
    input  logic [SLOT_W-1:0] rd_slot,
    input  logic [WORD_W-1:0] rd_word,
    input  logic              rd_free,
    input  logic [PATH_W-1:0] rd_tag,
    output logic              rdata_valid,
    output logic [PATH_W-1:0] rdata_tag,
    output logic [AXI_DW-1:0] rdata,

    // Every chunk of a killed slot
    input logic              release_valid,
    input logic [SLOT_W-1:0] release_slot,

    output logic [CHUNK_W-1:0] free_count
);

  logic [STAGE_CHUNKS-1:0] free_map;
  logic [SLOTS-1:0][PKT_CHUNKS-1:0][CHUNK_W-1:0] chunk_map;
  logic [SLOTS-1:0][NCHUNK_W-1:0] chunk_count;

  // Claim walk
  logic claiming;
  logic [SLOT_W-1:0] claim_slot;
  logic claim_rtx;
  logic [NCHUNK_W-1:0] claim_left;
  logic [NCHUNK_W-1:0] claim_k;
  logic claim_take;
  logic [CHUNK_W-1:0] claim_chunk;
  logic [3:0] payload_log2;
  logic [CHUNK_W-1:0] reserve;
  logic [CHUNK_W-1:0] hold_back;

  always_comb begin
    payload_log2 = max_payload_log2;
    if (payload_log2 < 4'd8) payload_log2 = 4'd8;
    if (payload_log2 > 4'd12) payload_log2 = 4'd12;
    reserve = CHUNK_W'(1) << (payload_log2 - 4'd8);
    if (reserve > CHUNK_W'(RESEND_CHUNKS)) reserve = CHUNK_W'(RESEND_CHUNKS);
  end

  // Claiming one chunk at a time cannot deadlock. Only the packet being claimed holds part of its
  // chunks, every other packet in staging has all of its own, and their reads never wait behind
  // the claiming packet's bursts in qh_tx_fetch.
  assign alloc_ready = !claiming;

  always_comb begin
    claim_chunk = '0;
    for (int c = STAGE_CHUNKS - 1; c >= 0; c--) begin
      if (free_map[c]) claim_chunk = CHUNK_W'(c);
    end
  end

  // A new packet leaves the reserve free only while a resend waits in the claim request. Chunks
  // held back at other times would sit idle while the payload reads wait for them.
  assign hold_back = (alloc_valid && alloc_rtx) ? reserve : '0;

  assign claim_take = claiming && (claim_left != '0) &&
      (free_count > (claim_rtx ? CHUNK_W'(0) : hold_back));
  assign claim_done = claiming && ((claim_left == '0) || ((claim_left == NCHUNK_W'(1)) && claim_take));
  assign claim_done_slot = claim_slot;
  assign claim_active = claiming;
  assign claim_count = claim_k;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claiming <= 1'b0;
      claim_left <= '0;
      claim_k <= '0;
      claim_slot <= '0;
      claim_rtx <= 1'b0;
    end else if (alloc_valid && alloc_ready) begin
      claiming <= 1'b1;
      claim_left <= alloc_chunks;
      claim_k <= '0;
      claim_slot <= alloc_slot;
      claim_rtx <= alloc_rtx;
    end else if (claiming) begin
      claim_left <= claim_left - NCHUNK_W'(claim_take);
      claim_k <= claim_k + NCHUNK_W'(claim_take);
      if (claim_done) claiming <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) chunk_count[alloc_slot] <= alloc_chunks;
    if (claim_take) chunk_map[claim_slot][PKT_CHUNK_W'(claim_k)] <= claim_chunk;
  end

  // Frees from reads and from killed slots
  logic [STAGE_CHUNKS-1:0] release_mask;
  logic read_free;

  // Read request register
  // The chunk is looked up in the cycle of the grant and the macro is read from registers in the
  // next, so the frame pick and the chunk table do not lie in front of the macro address. The
  // chunk is freed with the read, a cycle after the grant, from a one-hot mask decoded in the grant
  // cycle, because the chunk register already drives every macro address.
  logic rq_valid;
  logic rq_free;
  logic [CHUNK_W-1:0] rq_chunk;
  logic [1:0] rq_word;
  logic [PATH_W-1:0] rq_tag;
  logic [STAGE_CHUNKS-1:0] rq_free_mask;
  logic [CHUNK_W-1:0] grant_chunk;

  assign grant_chunk = chunk_map[rd_slot][rd_word[WORD_W-1:2]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_valid <= 1'b0;
      rq_free_mask <= '0;
    end else begin
      rq_valid <= rd_valid;
      rq_free_mask <= '0;
      if (rd_valid && rd_free) rq_free_mask[grant_chunk] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rq_free  <= rd_free;
      rq_chunk <= grant_chunk;
      rq_word  <= rd_word[1:0];
      rq_tag   <= rd_tag;
    end
  end

  assign read_free  = rq_valid && rq_free;

  always_comb begin
    release_mask = '0;
    for (int k = 0; k < PKT_CHUNKS; k++) begin
      if (release_valid && (k < 32'(chunk_count[release_slot]))) begin
        release_mask[chunk_map[release_slot][k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map   <= '1;
      free_count <= CHUNK_W'(STAGE_CHUNKS);
    end else begin
      logic [STAGE_CHUNKS-1:0] next_map;
      next_map = free_map | release_mask | rq_free_mask;
      if (claim_take) next_map[claim_chunk] = 1'b0;
      free_map <= next_map;
      free_count <= free_count + CHUNK_W'(read_free) - CHUNK_W'(claim_take) +
          (release_valid ? CHUNK_W'(chunk_count[release_slot]) : '0);
    end
  end

  // Banks
  logic [CHUNK_W-1:0] even_chunk;
  logic [CHUNK_W-1:0] odd_chunk;
  logic [1:0] bank_rd_en;
  logic [BANK_AW-1:0] bank_rd_addr;
  logic [1:0][AXI_DW-1:0] bank_rd_data;
  logic [1:0] bank_wr_en;
  logic [1:0][BANK_AW-1:0] bank_wr_addr;
  logic [1:0][AXI_SW-1:0] bank_wr_be;
  logic rd_bank_q;

  assign even_chunk = chunk_map[wr_slot][wr_even_pair[PAIR_W-1:1]];
  assign odd_chunk = chunk_map[wr_slot][wr_odd_pair[PAIR_W-1:1]];

  assign bank_wr_en[0] = wr_valid && (|wr_even_be);
  assign bank_wr_en[1] = wr_valid && (|wr_odd_be);
  assign bank_wr_addr[0] = {even_chunk, wr_even_pair[0]};
  assign bank_wr_addr[1] = {odd_chunk, wr_odd_pair[0]};
  assign bank_wr_be[0] = wr_even_be;
  assign bank_wr_be[1] = wr_odd_be;

  assign bank_rd_en[0] = rq_valid && !rq_word[0];
  assign bank_rd_en[1] = rq_valid && rq_word[0];
  assign bank_rd_addr = {rq_chunk, rq_word[1]};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    qh_ram_1r1w_be #(
        .WIDTH(AXI_DW),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr),
        .rd_data(bank_rd_data[b]),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_be  (bank_wr_be[b]),
        .wr_data(wr_data)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_valid <= 1'b0;
    end else begin
      rdata_valid <= rq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_valid) begin
      rdata_tag <= rq_tag;
      rd_bank_q <= rq_word[0];
    end
  end

  assign rdata = bank_rd_data[rd_bank_q];

endmodule
