// Atomic properties of qh_resp, bound into it, with the behaviour of its neighbours as assumptions
module qh_resp_props
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input qh_rsp_flops_t                   entries    [RSP_ENTRIES],
    input logic          [  RSP_ENTRY_W:0] free_count,
    input logic                            take,
    input logic          [RSP_ENTRY_W-1:0] take_entry,
    input logic                            req_at_epsn,

    input logic                   start_valid,
    input logic                   start_ready,
    input logic [RSP_ENTRY_W-1:0] start_entry,

    input logic                    end_valid,
    input logic [ RSP_ENTRY_W-1:0] end_entry,
    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic [CLIENT_TAG_W-1:0] ar_tag,
    input logic [             7:0] ar_len,
    input logic                    r_valid,
    input logic                    r_last,
    input logic [CLIENT_TAG_W-1:0] r_tag,
    input logic                    aw_valid,
    input logic                    aw_ready,
    input logic [CLIENT_TAG_W-1:0] aw_tag,
    input logic                    w_valid,
    input logic                    w_ready,
    input logic                    b_valid,
    input logic [CLIENT_TAG_W-1:0] b_tag,

    // Two entries the solver picks once
    input logic [RSP_ENTRY_W-1:0] first,
    input logic [RSP_ENTRY_W-1:0] second
);

  logic [RSP_ENTRY_W-1:0] first_q;
  logic [RSP_ENTRY_W-1:0] second_q;
  logic                   picked;

  always_ff @(posedge clk) begin
    first_q  <= first;
    second_q <= second;
    picked   <= 1'b1;
  end

  always_comb begin
    assume (first != second);
    if (picked) assume ((first == first_q) && (second == second_q));
  end

  // Shadow of the neighbours: entries owed a start record, open reads and writes
  logic [RSP_ENTRIES-1:0] held;
  logic [RSP_ENTRIES-1:0] reading;
  logic [RSP_ENTRIES-1:0] writing;
  logic [RSP_ENTRIES-1:0] written;
  logic [RSP_ENTRIES-1:0] read_issued;
  logic [RSP_ENTRIES-1:0] write_issued;
  logic                   ar_fire;
  logic                   aw_fire;

  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      reading <= '0;
      writing <= '0;
      written <= '0;
      read_issued <= '0;
      write_issued <= '0;
    end else begin
      if (start_valid && start_ready) held[start_entry] <= 1'b0;
      if (r_valid) reading[r_tag[RSP_ENTRY_W-1:0]] <= 1'b0;
      if (w_valid && w_ready) begin
        writing[aw_tag[RSP_ENTRY_W-1:0]] <= 1'b0;
        written[aw_tag[RSP_ENTRY_W-1:0]] <= 1'b1;
      end
      if (b_valid) written[b_tag[RSP_ENTRY_W-1:0]] <= 1'b0;
      if (ar_fire) begin
        reading[ar_tag[RSP_ENTRY_W-1:0]] <= 1'b1;
        read_issued[ar_tag[RSP_ENTRY_W-1:0]] <= 1'b1;
      end
      if (aw_fire) begin
        writing[aw_tag[RSP_ENTRY_W-1:0]] <= 1'b1;
        write_issued[aw_tag[RSP_ENTRY_W-1:0]] <= 1'b1;
      end
      if (take) begin
        held[take_entry] <= 1'b1;
        read_issued[take_entry] <= 1'b0;
        write_issued[take_entry] <= 1'b0;
      end
    end
  end

  // Environment: qh_reseq starts held entries once, AXI answers what was asked, qh_tx ends jobs
  // it was given
  always_comb begin
    if (rst_n) begin
      assume (!start_valid || held[start_entry]);
      assume (!r_valid || (reading[r_tag[RSP_ENTRY_W-1:0]] && r_last));
      assume (!b_valid || written[b_tag[RSP_ENTRY_W-1:0]]);
      assume (!end_valid || (entries[end_entry].jobs != '0));
    end
  end

  // At most one atomic per 64-byte line between its AXI read and its release
  always_comb begin
    if (rst_n) begin
      assert (!((entries[first].state == RSP_RUN) && (entries[second].state == RSP_RUN) &&
                (entries[first].line == entries[second].line)));
    end
  end

  // An atomic reads and writes host memory at most once per accepted request
  always_comb begin
    if (rst_n) begin
      assert (!(ar_fire && read_issued[ar_tag[RSP_ENTRY_W-1:0]]));
      assert (!(aw_fire && write_issued[aw_tag[RSP_ENTRY_W-1:0]]));
      assert (!(aw_fire && !read_issued[aw_tag[RSP_ENTRY_W-1:0]]));
    end
  end

  // The last free entry goes only to a request at its connection's cumulative point
  always_comb begin
    if (rst_n) assert (!(take && !req_at_epsn && (free_count < 2)));
  end

  // Reachability of the states above
  always_comb begin
    if (rst_n) begin
      cover ((entries[first].state == RSP_RUN) && (entries[second].state == RSP_WAIT) &&
             (entries[first].line == entries[second].line));
      cover (take && req_at_epsn && (free_count == 1));
    end
  end

endmodule

bind qh_resp qh_resp_props u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .entries    (entries),
    .free_count (free_count),
    .take       (take),
    .take_entry (take_entry),
    .req_at_epsn(req.at_epsn),
    .start_valid(rstart.start_valid),
    .start_ready(rstart.start_ready),
    .start_entry(rstart.start_entry),
    .end_valid  (tx.end_valid),
    .end_entry  (tx.end_entry),
    .ar_valid   (rd.ar_valid),
    .ar_ready   (rd.ar_ready),
    .ar_tag     (rd.ar_tag),
    .ar_len     (rd.ar_len),
    .r_valid    (rd.r_valid),
    .r_last     (rd.r_last),
    .r_tag      (rd.r_tag),
    .aw_valid   (wr.aw_valid),
    .aw_ready   (wr.aw_ready),
    .aw_tag     (wr.aw_tag),
    .w_valid    (wr.w_valid),
    .w_ready    (wr.w_ready),
    .b_valid    (wr.b_valid),
    .b_tag      (wr.b_tag),
    .first      (),
    .second     ()
);
