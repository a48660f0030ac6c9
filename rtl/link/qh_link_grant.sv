// Path grants. Each path keeps a congestion score that rises with every acknowledgment mark for
// it and decays with time. A path takes a second grant while its first frame is still going out,
// so that the next frame is chained and waiting when the first ends. qh_tx keeps a path closed
// until the last flits of that frame. A request goes to an up, open path of its set with fewer
// than two frames, preferring idle paths, then paths whose credit covers the
// whole frame, then the lowest score, then the most credit, then the lower index.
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
    input  logic [              1:0]                         lane_pad,
    output logic [       PATH_W-1:0]                         gnt_path,
    input  logic [      N_PATHS-1:0]                         path_up,
    input  logic [      N_PATHS-1:0]                         path_open,
    input  logic [      N_PATHS-1:0]                         frame_done,
    input  logic [      N_PATHS-1:0][N_VCS-1:0][SCORE_W-1:0] credit_score,

    input logic               marks_valid,
    input logic [N_PATHS-1:0] marks,

    output logic [N_PATHS-1:0] busy
);

  localparam int unsigned DECAY_W = $clog2(DECAY_PERIOD);
  localparam int unsigned FRAMES_MAX = 2;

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

  // Ordering key, larger is better. The top two bits (idle, enough credit) are the only part that
  // depends on the request, so the compares of the rest are made for both VCs from state alone and
  // the late inputs only steer muxes.
  localparam int unsigned REST_W = CONG_W + SCORE_W;

  logic [N_PATHS-1:0] eligible;
  logic [N_PATHS-1:0][1:0] top;
  logic [N_PATHS-1:0][N_VCS-1:0][REST_W-1:0] rest;
  logic [N_PATHS-1:0][N_VCS-1:0] enough_vc;

  // Frames granted and not yet through, at most two per path
  logic [N_PATHS-1:0][1:0] frames;
  logic [N_PATHS-1:0] full;

  always_comb begin
    for (int p = 0; p < N_PATHS; p++) begin
      full[p] = (frames[p] == 2'(FRAMES_MAX));
      busy[p] = (frames[p] != '0);
    end
  end

  assign eligible = req_paths & path_up & path_open & ~full;

  // A frame padded up to a multiple of the lanes fits exactly when the unpadded length fits the
  // credit rounded down to that multiple, which keeps the adder off the request path.
  always_comb begin
    for (int p = 0; p < N_PATHS; p++) begin
      for (int v = 0; v < N_VCS; v++) begin
        logic [SCORE_W-1:0] credit;
        logic [SCORE_W-1:0] credit_floor;
        credit = credit_score[p][v];
        credit_floor = credit & ~SCORE_W'(lane_pad);
        enough_vc[p][v] = (SCORE_W'(req_flits) <= credit_floor) &&
            (credit >= SCORE_W'(FRAME_CREDIT_MIN));
        rest[p][v] = {~congestion[p], credit};
      end
      top[p] = {!busy[p], enough_vc[p][req_vc]};
    end
  end

  // Rest compares, a over b, for every pair the tree can meet
  logic [N_VCS-1:0] gt_10;
  logic [N_VCS-1:0] gt_32;
  logic [N_VCS-1:0][1:0][1:0] gt_hl;

  always_comb begin
    for (int v = 0; v < N_VCS; v++) begin
      gt_10[v] = rest[1][v] > rest[0][v];
      gt_32[v] = rest[3][v] > rest[2][v];
      for (int h = 0; h < 2; h++)
      for (int l = 0; l < 2; l++) gt_hl[v][h][l] = rest[2+h][v] > rest[l][v];
    end
  end

  // Two-level compare tree, lower index wins ties
  logic low_pick;
  logic high_pick;
  logic low_any;
  logic high_any;
  logic [1:0] low_top;
  logic [1:0] high_top;
  logic rest_high_over_low;

  always_comb begin
    low_pick = !eligible[0] ||
        (eligible[1] && ((top[1] > top[0]) || ((top[1] == top[0]) && gt_10[req_vc])));
    high_pick = !eligible[2] ||
        (eligible[3] && ((top[3] > top[2]) || ((top[3] == top[2]) && gt_32[req_vc])));
    low_any = |eligible[1:0];
    high_any = |eligible[3:2];
    low_top = low_pick ? top[1] : top[0];
    high_top = high_pick ? top[3] : top[2];
    rest_high_over_low = gt_hl[req_vc][high_pick][low_pick];

    if (!low_any || (high_any && ((high_top > low_top) ||
                                  ((high_top == low_top) && rest_high_over_low)))) begin
      gnt_path = {1'b1, high_pick};
    end else begin
      gnt_path = {1'b0, low_pick};
    end
  end

  assign req_ready = |eligible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
    end else begin
      for (int p = 0; p < N_PATHS; p++) begin
        logic granted;
        granted = req_valid && req_ready && (gnt_path == PATH_W'(p));
        frames[p] <= frames[p] + 2'(granted) - 2'(frame_done[p]);
      end
    end
  end

endmodule
