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
  localparam int unsigned ORDER_W = 2 + CONG_W + SCORE_W;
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

  // Ordering key, larger is better
  logic [N_PATHS-1:0] eligible;
  logic [N_PATHS-1:0][ORDER_W-1:0] key;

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

  always_comb begin
    for (int p = 0; p < N_PATHS; p++) begin
      logic [SCORE_W-1:0] credit;
      logic enough;
      credit = credit_score[p][req_vc];
      enough = (credit >= SCORE_W'(req_flits)) && (credit >= SCORE_W'(FRAME_CREDIT_MIN));
      key[p] = {!busy[p], enough, ~congestion[p], credit};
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
