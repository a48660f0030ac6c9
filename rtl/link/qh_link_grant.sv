// Path grants. Each path keeps a congestion score that rises with every acknowledgment mark for
// it and decays with time. A request goes to an idle, up path of its set, preferring paths whose
// credit covers the whole frame, then the lowest score, then the most credit, then the lower index.
module qh_link_grant
  import qh_pkg::*;
#(
    parameter int unsigned SCORE_W = 10,
    parameter int unsigned CONG_W = 8,
    parameter int unsigned MARK_STEP = 64,
    parameter int unsigned DECAY_PERIOD = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                                             req_valid,
    output logic                                             req_ready,
    input  logic                                             req_vc,
    input  logic [      N_PATHS-1:0]                         req_paths,
    input  logic [FRAME_FLITS_W-1:0]                         req_flits,
    output logic [       PATH_W-1:0]                         gnt_path,
    input  logic [      N_PATHS-1:0]                         path_up,
    input  logic [      N_PATHS-1:0]                         frame_done,
    input  logic [      N_PATHS-1:0][N_VCS-1:0][SCORE_W-1:0] credit_score,

    input logic               marks_valid,
    input logic [N_PATHS-1:0] marks,

    output logic [N_PATHS-1:0] busy
);

  localparam int unsigned DECAY_W = $clog2(DECAY_PERIOD);
  localparam int unsigned ORDER_W = 1 + CONG_W + SCORE_W;

  // Congestion scores
  logic [N_PATHS-1:0][CONG_W-1:0] congestion;
  logic [DECAY_W-1:0] decay_timer;
  logic decay;

  assign decay = (decay_timer == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decay_timer <= '0;
      congestion  <= '0;
    end else begin
      decay_timer <= decay_timer + 1'b1;
      for (int p = 0; p < N_PATHS; p++) begin
        if (marks_valid && marks[p]) begin
          if (congestion[p] > CONG_W'((1 << CONG_W) - 1 - MARK_STEP)) congestion[p] <= '1;
          else congestion[p] <= congestion[p] + CONG_W'(MARK_STEP);
        end else if (decay && (congestion[p] != '0)) begin
          congestion[p] <= congestion[p] - 1'b1;
        end
      end
    end
  end

  // Ordering key, larger is better
  logic [N_PATHS-1:0] eligible;
  logic [N_PATHS-1:0][ORDER_W-1:0] key;

  assign eligible = req_paths & path_up & ~busy;

  always_comb begin
    for (int p = 0; p < N_PATHS; p++) begin
      logic [SCORE_W-1:0] credit;
      logic enough;
      credit = credit_score[p][req_vc];
      enough = (credit >= SCORE_W'(req_flits)) && (credit >= SCORE_W'(FRAME_CREDIT_MIN));
      key[p] = {enough, ~congestion[p], credit};
    end
  end

  // Two-level compare tree, lower index wins ties
  logic low_pick;
  logic high_pick;
  logic low_any;
  logic high_any;
  logic [ORDER_W-1:0] low_key;
  logic [ORDER_W-1:0] high_key;

  always_comb begin
    low_pick  = !eligible[0] || (eligible[1] && (key[1] > key[0]));
    high_pick = !eligible[2] || (eligible[3] && (key[3] > key[2]));
    low_any   = |eligible[1:0];
    high_any  = |eligible[3:2];
    low_key   = low_pick ? key[1] : key[0];
    high_key  = high_pick ? key[3] : key[2];

    if (!low_any || (high_any && (high_key > low_key))) begin
      gnt_path = {1'b1, high_pick};
    end else begin
      gnt_path = {1'b0, low_pick};
    end
  end

  assign req_ready = |eligible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        if (req_valid && req_ready && (gnt_path == PATH_W'(p))) busy[p] <= 1'b1;
        else if (frame_done[p]) busy[p] <= 1'b0;
      end
    end
  end

endmodule
