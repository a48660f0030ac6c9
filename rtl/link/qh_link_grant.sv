// Path grants: an idle, initialised path of the request with the most credit on its VC
module qh_link_grant
  import qh_pkg::*;
#(
    parameter int unsigned SCORE_W = 10
) (
    input logic clk,
    input logic rst_n,

    input  logic                                       req_valid,
    output logic                                       req_ready,
    input  logic                                       req_vc,
    input  logic [N_PATHS-1:0]                         req_paths,
    output logic [ PATH_W-1:0]                         gnt_path,
    input  logic [N_PATHS-1:0]                         path_up,
    input  logic [N_PATHS-1:0]                         frame_done,
    input  logic [N_PATHS-1:0][N_VCS-1:0][SCORE_W-1:0] credit_score
);

  logic [N_PATHS-1:0] busy;

  // Congestion and wider paths will lower or merge these scores
  function automatic logic [SCORE_W-1:0] path_score(input logic [SCORE_W-1:0] credit);
    return credit;
  endfunction

  logic [N_PATHS-1:0] eligible;
  logic [N_PATHS-1:0][SCORE_W-1:0] score;

  assign eligible = req_paths & path_up & ~busy;

  always_comb begin
    for (int p = 0; p < N_PATHS; p++) score[p] = path_score(credit_score[p][req_vc]);
  end

  // Two-level compare tree, lower index wins ties
  logic low_pick;
  logic high_pick;
  logic low_any;
  logic high_any;
  logic [SCORE_W-1:0] low_score;
  logic [SCORE_W-1:0] high_score;

  always_comb begin
    low_pick = !eligible[0] || (eligible[1] && (score[1] > score[0]));
    high_pick = !eligible[2] || (eligible[3] && (score[3] > score[2]));
    low_any = |eligible[1:0];
    high_any = |eligible[3:2];
    low_score = low_pick ? score[1] : score[0];
    high_score = high_pick ? score[3] : score[2];

    if (!low_any || (high_any && (high_score > low_score))) begin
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
