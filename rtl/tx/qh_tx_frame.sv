// One frame stream of qh_tx, one per path. After a start it sends the two header flits, the
// payload from staging zero padded to 16 bytes, pad flits for the width of the path it
// leaves on, and the CRC trailer. A second start waits in a register while a frame is going out,
// and its staging reads begin once the reads of the frame ahead are issued, so that its header
// follows the trailer ahead in the next cycle. Staging words are fetched into a three-word queue
// so that the shared read port, which visits each stream every fourth cycle, keeps a busy link fed.
module qh_tx_frame
  import qh_pkg::*;
  import qh_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame start
    input  logic                        start_valid,
    input  qh_hdr_t                     start_hdr,
    input  logic    [       SLOT_W-1:0] start_slot,
    input  logic    [       PLEN_W-1:0] start_len,
    input  logic    [FRAME_FLITS_W-1:0] start_flits,
    input  logic                        start_vc,
    input  logic                        start_rsp_data,
    input  logic                        start_rsp_error,
    input  logic    [  RSP_ENTRY_W-1:0] start_entry,
    input  logic    [              1:0] width_log2,
    output logic                        active,
    output logic                        waiting,
    output logic                        ending,

    // Response entries with a data frame here, from its start until its trailer is taken
    output logic [RSP_ENTRIES-1:0] rsp_data_busy,

    // Staging reads
    output logic              rd_req,
    input  logic              rd_gnt,
    output logic [SLOT_W-1:0] rd_slot,
    output logic [WORD_W-1:0] rd_word,
    output logic              rd_free,
    output logic              rd_last,
    input  logic              rdata_valid,
    input  logic [AXI_DW-1:0] rdata,
    output logic              slot_done,

    // Stream to qh_link
    output logic              s_valid,
    input  logic              s_ready,
    output logic [FLIT_W-1:0] s_data,
    output logic              s_sop,
    output logic              s_eop,
    output logic              s_vc,

    // Response frame of the flit in the output register, for the checker
    output logic                   s_rsp_data,
    output logic                   s_rsp_error,
    output logic [RSP_ENTRY_W-1:0] s_entry
);

  localparam int unsigned QW = 2;
  // Flits left in the frame when the next one may be granted, which covers the grant, the chain
  // answer and the start. A longer lead ties a packet to this path while another may free first.
  localparam int unsigned LEAD_FLITS = 12;

  // Frame going out
  qh_hdr_t hdr;
  logic [3:0] tail_bytes;
  logic [FRAME_FLITS_W-1:0] flits;
  logic [FRAME_FLITS_W-1:0] pos;
  logic [FRAME_FLITS_W-1:0] left;
  logic [FRAME_FLITS_W-1:0] pay_flits;
  logic [31:0] crc;
  logic vc;

  // Waiting frame
  qh_hdr_t next_hdr;
  logic [SLOT_W-1:0] next_slot;
  logic [PLEN_W-1:0] next_len;
  logic [FRAME_FLITS_W-1:0] next_flits;
  logic next_vc;
  logic next_read;

  // Response entry of the frame going out and of the waiting one
  logic cur_rsp_data;
  logic cur_rsp_error;
  logic [RSP_ENTRY_W-1:0] cur_entry;
  logic next_rsp_data;
  logic next_rsp_error;
  logic [RSP_ENTRY_W-1:0] next_entry;

  // Frame being read
  logic [WORD_W:0] rd_words;
  logic [WORD_W:0] rd_next;
  logic rd_done;

  // Word queue
  logic [AXI_DW-1:0] queue[STREAM_WORDS];
  logic [QW-1:0] q_wr;
  logic [QW-1:0] q_rd;
  logic [QW-1:0] q_count;
  logic [QW-1:0] inflight;

  function automatic logic [WORD_W:0] words_of(logic [PLEN_W-1:0] len);
    return (WORD_W + 1)'((32'(len) + 63) >> 6);
  endfunction

  // Reads
  assign rd_done = (rd_next == rd_words);
  assign rd_req = !rd_done && ((32'(q_count) + 32'(inflight)) < STREAM_WORDS);
  assign rd_word = WORD_W'(rd_next);
  assign rd_last = (rd_next == rd_words - 1'b1);
  assign rd_free = (rd_next[1:0] == 2'd3) || rd_last;
  assign slot_done = rd_req && rd_gnt && rd_last;

  // Flit selection
  logic [FRAME_FLITS_W-1:0] pay_index;
  logic in_payload;
  logic is_trailer;
  logic flit_avail;
  logic flit_load;
  logic word_pop;
  logic [FLIT_W-1:0] flit;
  logic [FLIT_W-1:0] crc_input;
  logic [FLIT_W-1:0] byte_keep;

  // An init can send a frame granted on a striped path out on a single link, so the padding
  // follows the grouping in use until the header has been taken
  logic hdr_pending;
  logic [FRAME_FLITS_W-1:0] pad_mask;
  logic [FRAME_FLITS_W-1:0] regrouped;

  assign hdr_pending = active && ((pos == '0) || (s_valid && s_sop));
  assign pad_mask = FRAME_FLITS_W'((1 << width_log2) - 1);
  assign regrouped = (pay_flits + FRAME_FLITS_W'(HDR_FLITS + 1) + pad_mask) & ~pad_mask;

  assign pay_index = pos - FRAME_FLITS_W'(HDR_FLITS);
  assign in_payload = (pos >= FRAME_FLITS_W'(HDR_FLITS)) && (pay_index < pay_flits);
  assign is_trailer = (pos == flits - 1'b1);
  assign flit_avail = active && (!in_payload || (q_count != '0));
  assign flit_load = flit_avail && (!s_valid || s_ready);
  assign word_pop = flit_load && in_payload &&
      ((pay_index[1:0] == 2'd3) || (pay_index == pay_flits - 1'b1));

  // Bytes past the end of the payload go out as zeros
  always_comb begin
    byte_keep = '1;
    if (in_payload && (pay_index == pay_flits - 1'b1) && (tail_bytes != '0)) begin
      for (int b = 0; b < FLIT_BYTES; b++) begin
        byte_keep[b*8+:8] = (b < 32'(tail_bytes)) ? 8'hFF : 8'h00;
      end
    end
  end

  always_comb begin
    if (pos == '0) flit = hdr[FLIT_W-1:0];
    else if (pos == FRAME_FLITS_W'(1)) flit = hdr[2*FLIT_W-1:FLIT_W];
    else if (in_payload) flit = queue[q_rd][pay_index[1:0]*FLIT_W+:FLIT_W] & byte_keep;
    else if (is_trailer) flit = {96'b0, ~crc};
    else flit = '0;
  end

  always_comb begin
    crc_input = flit;
    if (pos == '0) crc_input[HDR_CMARK_BIT] = 1'b0;
  end

  // Hand-overs: the waiting frame goes out once the trailer ahead is loaded, a start goes
  // straight out on an idle stream, and reads move on once the frame ahead has issued its last.
  logic out_free;
  logic load_next;
  logic load_start;
  logic hold_start;
  logic read_next;
  logic read_start;

  assign out_free = !active || (flit_load && is_trailer);
  assign ending = active && (left <= FRAME_FLITS_W'(LEAD_FLITS));
  assign load_next = out_free && waiting;
  assign load_start = out_free && !waiting && start_valid;
  assign hold_start = start_valid && !load_start;
  assign read_next = rd_done && waiting && !next_read;
  assign read_start = rd_done && start_valid && !waiting;

  // Frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      waiting <= 1'b0;
      next_read <= 1'b0;
      pos <= '0;
      left <= '0;
      rd_next <= '0;
      rd_words <= '0;
      crc <= '1;
      s_valid <= 1'b0;
      q_wr <= '0;
      q_rd <= '0;
      q_count <= '0;
      inflight <= '0;
    end else begin
      if (load_next || load_start) begin
        active <= 1'b1;
        pos <= '0;
        left <= load_next ? next_flits : start_flits;
        crc <= '1;
      end else if (flit_load) begin
        pos  <= pos + 1'b1;
        left <= left - 1'b1;
        if (!is_trailer) crc <= crc32_step128(crc, crc_input);
        if (is_trailer) active <= 1'b0;
      end
      if (!load_next && !load_start && hdr_pending) begin
        left <= regrouped - pos - FRAME_FLITS_W'(flit_load);
      end

      if (hold_start) begin
        waiting   <= 1'b1;
        next_read <= read_start;
      end else if (load_next) begin
        waiting   <= 1'b0;
        next_read <= 1'b0;
      end else if (read_next) begin
        next_read <= 1'b1;
      end

      if (read_next) begin
        rd_next  <= '0;
        rd_words <= words_of(next_len);
      end else if (read_start) begin
        rd_next  <= '0;
        rd_words <= words_of(start_len);
      end else if (rd_req && rd_gnt) begin
        rd_next <= rd_next + 1'b1;
      end

      if (flit_load) s_valid <= 1'b1;
      else if (s_ready) s_valid <= 1'b0;

      if (rdata_valid) q_wr <= (q_wr == QW'(STREAM_WORDS - 1)) ? '0 : q_wr + 1'b1;
      if (word_pop) q_rd <= (q_rd == QW'(STREAM_WORDS - 1)) ? '0 : q_rd + 1'b1;
      q_count  <= q_count + QW'(rdata_valid) - QW'(word_pop);
      inflight <= inflight + QW'(rd_req && rd_gnt) - QW'(rdata_valid);
    end
  end

  always_comb begin
    rsp_data_busy = '0;
    if (active && cur_rsp_data) rsp_data_busy[cur_entry] = 1'b1;
    if (waiting && next_rsp_data) rsp_data_busy[next_entry] = 1'b1;
    if (s_valid && s_rsp_data) rsp_data_busy[s_entry] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_rsp_data <= 1'b0;
      cur_rsp_error <= 1'b0;
      next_rsp_data <= 1'b0;
      next_rsp_error <= 1'b0;
      s_rsp_data <= 1'b0;
      s_rsp_error <= 1'b0;
    end else begin
      if (load_next) begin
        cur_rsp_data  <= next_rsp_data;
        cur_rsp_error <= next_rsp_error;
      end else if (load_start) begin
        cur_rsp_data  <= start_rsp_data;
        cur_rsp_error <= start_rsp_error;
      end
      if (hold_start) begin
        next_rsp_data  <= start_rsp_data;
        next_rsp_error <= start_rsp_error;
      end
      if (flit_load) begin
        s_rsp_data  <= cur_rsp_data;
        s_rsp_error <= cur_rsp_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_next) cur_entry <= next_entry;
    else if (load_start) cur_entry <= start_entry;
    if (hold_start) next_entry <= start_entry;
    if (flit_load) s_entry <= cur_entry;
  end

  always_ff @(posedge clk) begin
    if (load_next) begin
      hdr <= next_hdr;
      tail_bytes <= next_len[3:0];
      flits <= next_flits;
      vc <= next_vc;
      pay_flits <= FRAME_FLITS_W'((32'(next_len) + 15) >> 4);
    end else if (load_start) begin
      hdr <= start_hdr;
      tail_bytes <= start_len[3:0];
      flits <= start_flits;
      vc <= start_vc;
      pay_flits <= FRAME_FLITS_W'((32'(start_len) + 15) >> 4);
    end else if (hdr_pending) begin
      flits <= regrouped;
    end
    if (hold_start) begin
      next_hdr <= start_hdr;
      next_slot <= start_slot;
      next_len <= start_len;
      next_flits <= start_flits;
      next_vc <= start_vc;
    end
    if (read_next) rd_slot <= next_slot;
    else if (read_start) rd_slot <= start_slot;
    if (rdata_valid) queue[q_wr] <= rdata;
    if (flit_load) begin
      s_data <= flit;
      s_sop  <= (pos == '0);
      s_eop  <= is_trailer;
      s_vc   <= vc;
    end
  end

endmodule
