// Frame records and per-lane write order of the receive buffers. Every frame gets a record in the
// buffer of its path's first lane and VC, holding the path width, the lane of its first flit and
// where its share starts in each lane's buffer, and qh_rx and qh_place address the frame by that
// record and a flit number. Each lane also keeps its shares in write order, and a share freed
// ahead of an older one on the same lane holds its credit until the older one is freed too,
// because a lane buffer can hold frames of two order queues after a grouping change.
module qh_link_order
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Flits as written into the lane buffers
    input logic [N_LINKS-1:0]                  wr_valid,
    input logic [N_LINKS-1:0]                  wr_sop,
    input logic [N_LINKS-1:0]                  wr_first,
    input logic [N_LINKS-1:0]                  wr_vc,
    input logic [N_LINKS-1:0][RXBUF_PTR_W-1:0] wr_addr,
    input logic [N_LINKS-1:0][            1:0] wr_width,

    // Frame address of a start of frame on each lane
    output logic [N_LINKS-1:0][RXBUF_ADDR_W-1:0] sop_addr,

    // Frees by frame, from qh_place, and by lane share in write order, to qh_link_frame
    input  logic                                        free_valid,
    input  logic [   RXBUF_ID_W-1:0]                    free_buf,
    input  logic [FRAME_FLITS_W-1:0]                    free_flits,
    output logic [      N_LINKS-1:0]                    lane_free_valid,
    output logic [      N_LINKS-1:0]                    lane_free_vc,
    output logic [      N_LINKS-1:0][FRAME_FLITS_W-1:0] lane_free_flits,

    // Read of four flits of a frame, mapped to one read per lane
    input  logic                                     rd_valid,
    input  logic [  RXBUF_ID_W-1:0]                  rd_buf,
    input  logic [RXBUF_ADDR_W-1:0]                  rd_addr,
    output logic [     N_LINKS-1:0]                  rd_lane,
    output logic [     N_LINKS-1:0][RXBUF_PTR_W-1:0] rd_ptr,
    output logic [     N_LINKS-1:0][            1:0] rd_flit_lane,
    output logic [     N_LINKS-1:0][            1:0] rd_flit_slot
);

  localparam int unsigned RECORDS = 1 << RXBUF_RECORD_W;
  localparam int unsigned SHARES = RECORDS;
  localparam int unsigned SHARE_W = $clog2(SHARES);

  typedef struct packed {
    logic [1:0]                          width;
    logic [1:0]                          rot;
    logic [N_LINKS-1:0][RXBUF_PTR_W-1:0] base;
    logic [N_LINKS-1:0][SHARE_W-1:0]     share;
  } record_t;

  function automatic logic [1:0] width_mask(input logic [1:0] width);
    return width[1] ? 2'd3 : {1'b0, width[0]};
  endfunction

  function automatic logic [1:0] width_shift(input logic [1:0] width);
    return width[1] ? 2'd2 : {1'b0, width[0]};
  endfunction

  // Several lanes write records in one cycle and reads, frees and writes all look them up at
  // once, so the records stay in flops
  record_t [N_RXBUF-1:0][RECORDS-1:0] records;
  logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0] rec_head;
  logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0] rec_tail;
  logic [N_RXBUF-1:0][RXBUF_RECORD_W-1:0] rec_open;

  // Lane shares in write order
  logic [N_RXBUF-1:0][SHARES-1:0] share_freed;
  logic [N_RXBUF-1:0][SHARES-1:0][FRAME_FLITS_W-1:0] share_flits;
  logic [N_RXBUF-1:0][SHARE_W-1:0] share_head;
  logic [N_RXBUF-1:0][SHARE_W-1:0] share_tail;

  // Record writes
  logic [N_LINKS-1:0] starts;
  logic [N_LINKS-1:0][1:0] path_first;
  logic [N_LINKS-1:0][RXBUF_RECORD_W-1:0] wr_record;

  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      logic [1:0] mask;
      logic [RXBUF_ID_W-1:0] b;
      mask = width_mask(wr_width[l]);
      path_first[l] = 2'(l) & ~mask;
      b = {path_first[l], wr_vc[l]};
      starts[l] = wr_valid[l] && wr_sop[l];
      sop_addr[l] = {rec_tail[b], RXBUF_PTR_W'(0)};
    end

    // A word holds one frame, so a start anywhere in it names the record of all its lanes
    for (int l = 0; l < N_LINKS; l++) begin
      logic [RXBUF_ID_W-1:0] b;
      logic started;
      b = {path_first[l], wr_vc[l]};
      started = 1'b0;
      for (int k = 0; k < N_LINKS; k++) begin
        if (starts[k] && (path_first[k] == path_first[l]) && (wr_vc[k] == wr_vc[l])) begin
          started = 1'b1;
        end
      end
      wr_record[l] = started ? rec_tail[b] : rec_open[b];
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LINKS; l++) begin
      logic [RXBUF_ID_W-1:0] b;
      logic [1:0] lane;
      b = {path_first[l], wr_vc[l]};
      lane = 2'(l) - path_first[l];
      if (starts[l]) begin
        records[b][wr_record[l]].width <= wr_width[l];
        records[b][wr_record[l]].rot   <= lane;
      end
      if (wr_valid[l] && wr_first[l]) begin
        records[b][wr_record[l]].base[lane]  <= wr_addr[l];
        records[b][wr_record[l]].share[lane] <= share_tail[{2'(l), wr_vc[l]}];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_tail <= '0;
      rec_open <= '0;
    end else begin
      for (int b = 0; b < N_RXBUF; b++) begin
        logic started;
        started = 1'b0;
        for (int l = 0; l < N_LINKS; l++) begin
          if (starts[l] && ({path_first[l], wr_vc[l]} == RXBUF_ID_W'(b))) started = 1'b1;
        end
        if (started) begin
          rec_tail[b] <= rec_tail[b] + 1'b1;
          rec_open[b] <= rec_tail[b];
        end
      end
    end
  end

  // Frees. The record at the head of the buffer names the lane shares of the frame.
  logic [1:0] free_width;
  logic [1:0] free_rot;
  logic [N_LINKS-1:0][SHARE_W-1:0] free_share;
  logic [1:0] free_first;
  logic [1:0] free_mask;
  logic [1:0] free_shift;
  logic [N_RXBUF-1:0] inbound;
  logic [N_RXBUF-1:0][SHARE_W-1:0] inbound_share;
  logic [N_RXBUF-1:0][FRAME_FLITS_W-1:0] inbound_flits;

  assign free_width = records[free_buf][rec_head[free_buf]].width;
  assign free_rot   = records[free_buf][rec_head[free_buf]].rot;
  assign free_share = records[free_buf][rec_head[free_buf]].share;
  assign free_first = free_buf[RXBUF_ID_W-1:1];
  assign free_mask  = width_mask(free_width);
  assign free_shift = width_shift(free_width);

  always_comb begin
    inbound = '0;
    inbound_share = '0;
    inbound_flits = '0;
    for (int l = 0; l < N_LINKS; l++) begin
      logic [1:0] lane;
      logic [1:0] residue;
      logic [FRAME_FLITS_W-1:0] spare;
      lane = 2'(l) - free_first;
      residue = (lane - free_rot) & free_mask;
      spare = FRAME_FLITS_W'(free_mask) - FRAME_FLITS_W'(residue);
      if (free_valid && ((2'(l) & ~free_mask) == free_first) &&
          (free_flits > FRAME_FLITS_W'(residue))) begin
        inbound[{2'(l), free_buf[0]}] = 1'b1;
        inbound_share[{2'(l), free_buf[0]}] = free_share[lane];
        inbound_flits[{2'(l), free_buf[0]}] = (free_flits + spare) >> free_shift;
      end
    end
  end

  // A share freed at the head of its lane goes back in the same cycle. Otherwise it waits, and
  // each lane gives back one waiting share a cycle from its head.
  logic [N_RXBUF-1:0] bypass;
  logic [N_RXBUF-1:0] ready;
  logic [N_RXBUF-1:0] release_share;

  always_comb begin
    for (int q = 0; q < N_RXBUF; q++) begin
      bypass[q] = inbound[q] && (inbound_share[q] == share_head[q]);
      ready[q]  = share_freed[q][share_head[q]];
    end

    release_share = '0;
    lane_free_valid = '0;
    lane_free_vc = '0;
    lane_free_flits = '0;
    for (int l = 0; l < N_LINKS; l++) begin
      logic [RXBUF_ID_W-1:0] q0;
      logic [RXBUF_ID_W-1:0] q1;
      q0 = {2'(l), 1'b0};
      q1 = {2'(l), 1'b1};
      if (bypass[q0] || bypass[q1]) begin
        release_share[bypass[q1]?q1 : q0] = 1'b1;
        lane_free_valid[l] = 1'b1;
        lane_free_vc[l] = bypass[q1];
        lane_free_flits[l] = bypass[q1] ? inbound_flits[q1] : inbound_flits[q0];
      end else if (ready[q0] || ready[q1]) begin
        release_share[ready[q0]?q0 : q1] = 1'b1;
        lane_free_valid[l] = 1'b1;
        lane_free_vc[l] = !ready[q0];
        lane_free_flits[l] = ready[q0] ? share_flits[q0][share_head[q0]] :
            share_flits[q1][share_head[q1]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_head <= '0;
      share_head <= '0;
      share_tail <= '0;
      share_freed <= '0;
    end else begin
      if (free_valid) rec_head[free_buf] <= rec_head[free_buf] + 1'b1;
      for (int q = 0; q < N_RXBUF; q++) begin
        if (release_share[q]) begin
          share_head[q] <= share_head[q] + 1'b1;
          share_freed[q][share_head[q]] <= 1'b0;
        end
        if (inbound[q] && !(release_share[q] && bypass[q])) begin
          share_freed[q][inbound_share[q]] <= 1'b1;
        end
      end
      for (int l = 0; l < N_LINKS; l++) begin
        if (wr_valid[l] && wr_first[l]) begin
          share_tail[{2'(l), wr_vc[l]}] <= share_tail[{2'(l), wr_vc[l]}] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < N_RXBUF; q++) begin
      if (inbound[q]) share_flits[q][inbound_share[q]] <= inbound_flits[q];
    end
  end

  // Reads. Flit k of a frame lies on lane (k + rot) mod W of its path, at that lane's base plus
  // k / W, so each lane of the path reads from the first of its flits at or after the address.
  logic [1:0] rd_width;
  logic [1:0] rd_rot;
  logic [N_LINKS-1:0][RXBUF_PTR_W-1:0] rd_base;
  logic [1:0] rd_first;
  logic [1:0] rd_mask;
  logic [1:0] rd_shift;
  logic [RXBUF_PTR_W-1:0] rd_flit;

  assign rd_width = records[rd_buf][rd_addr[RXBUF_ADDR_W-1:RXBUF_PTR_W]].width;
  assign rd_rot   = records[rd_buf][rd_addr[RXBUF_ADDR_W-1:RXBUF_PTR_W]].rot;
  assign rd_base  = records[rd_buf][rd_addr[RXBUF_ADDR_W-1:RXBUF_PTR_W]].base;
  assign rd_first = rd_buf[RXBUF_ID_W-1:1];
  assign rd_mask  = width_mask(rd_width);
  assign rd_shift = width_shift(rd_width);
  assign rd_flit  = rd_addr[RXBUF_PTR_W-1:0];

  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      logic [1:0] lane;
      logic [1:0] residue;
      logic later;
      lane = 2'(l) - rd_first;
      residue = (lane - rd_rot) & rd_mask;
      later = (residue < (rd_flit[1:0] & rd_mask));
      rd_lane[l] = rd_valid && ((2'(l) & ~rd_mask) == rd_first);
      rd_ptr[l] = rd_base[lane] + (rd_flit >> rd_shift) + RXBUF_PTR_W'(later);
      rd_flit_lane[l] = rd_first + ((rd_flit[1:0] + 2'(l) + rd_rot) & rd_mask);
      rd_flit_slot[l] = 2'(l) >> rd_shift;
    end
  end

endmodule
