// NAKs an entry owes, in a few slots beside its windows. Stage 1 applies the operation to the slots,
// and stage 2 picks the NAK the entry sends next and clears the slots that the advance passes. A
// NAK that finds every slot taken is dropped and counted, and its PSN is left to the sender's timer.
module qh_reseq_owed
  import qh_pkg::*;
  import qh_reseq_pkg::*;
(
    input logic clk,

    // Stage 1
    input  reseq_step_e                 s1_op,
    input  qh_chk_result_e              s1_result,
    input  logic                        s1_rsp,
    input  logic           [ PSN_W-1:0] s1_psn,
    input  logic           [ PSN_W-1:0] s1_pred,
    input  logic                        s1_lost,
    input  logic           [ PSN_W-1:0] s1_pred_offset,
    input  logic           [ PSN_W-1:0] s1_rsp_pred_offset,
    input  logic                        s1_in_window,
    input  logic                        s1_refuse,
    input  qh_nak_e                     s1_refuse_reason,
    input  qh_nak_e                     s1_reason,
    input  logic                        s1_sent_match,
    input  logic                        s1_sent_nak,
    input  logic                        s1_sent_nak_rsp,
    input  qh_nak_e                     s1_sent_reason,
    input  logic           [ PSN_W-1:0] s1_sent_nak_psn,
    input  logic                        s1_sent_renew,
    input  logic                        s1_sent_renew_lost,
    input  logic           [ PSN_W-1:0] s1_epsn,
    input  logic           [ PSN_W-1:0] s1_resp_epsn,
    input  owed_t                       s1_owed,
    input  logic           [WINDOW-1:0] s1_placed,
    input  logic           [WINDOW-1:0] s1_received,
    output logic                        s1_nak_set,

    // Stage 2
    input  reseq_step_e                  s2_op,
    input  logic        [     PSN_W-1:0] s2_epsn,
    input  logic        [     PSN_W-1:0] s2_resp_epsn,
    input  logic        [           8:0] s2_span,
    input  logic        [RSP_SPAN_W-1:0] s2_rsp_span,
    output owed_head_t                   s2_head,
    output owed_t                        owed_wr,
    output logic                         s2_overflow
);

  function automatic logic [1:0] owed_code(input qh_nak_e reason);
    unique case (reason)
      NAK_LOST:        return 2'(NAK_LOST);
      NAK_RETRY_LATER: return 2'(NAK_RETRY_LATER);
      default:         return 2'(NAK_ACCESS);
    endcase
  endfunction

  // Stage 1: withdraw, add and replace
  logic  [PSN_W-1:0] s1_far_offset;
  logic  [PSN_W-1:0] s1_rsp_far_offset;
  logic  [PSN_W-1:0] s1_sent_offset;
  logic  [PSN_W-1:0] s1_rsp_sent_offset;
  logic              s1_overflow;
  owed_t             s1_owed_new;

  assign s1_far_offset = s1_owed.far_psn - s1_epsn;
  assign s1_rsp_far_offset = s1_owed.rsp_far_psn - s1_resp_epsn;
  assign s1_sent_offset = s1_sent_nak_psn - s1_epsn;
  assign s1_rsp_sent_offset = s1_sent_nak_psn - s1_resp_epsn;

  // Put a NAK into its PSN's slot or a free one. A lost NAK leaves a NAK already owed alone, and a
  // refusal writes its reason over it.
  function automatic owed_t owed_put(input owed_t owed, input logic rsp,
                                     input logic [PSN_W-1:0] psn, input logic [1:0] code,
                                     output logic full);
    owed_t                  next;
    logic  [OWED_SLOTS-1:0] hit;
    logic                   placed;
    next = owed;
    hit  = owed_match(owed, rsp, psn);
    full = 1'b0;
    if (hit != '0) begin
      if (code != 2'(NAK_LOST)) begin
        for (int i = 0; i < OWED_SLOTS; i++) if (hit[i]) next.slot[i].reason = code;
      end
    end else begin
      placed = 1'b0;
      for (int i = 0; i < OWED_SLOTS; i++) begin
        if (!placed && !owed.slot[i].valid) begin
          placed = 1'b1;
          next.slot[i].valid = 1'b1;
          next.slot[i].rsp = rsp;
          next.slot[i].reason = code;
          next.slot[i].psn = owed_key(rsp, psn);
        end
      end
      full = !placed;
    end
    return next;
  endfunction

  function automatic owed_t owed_take(input owed_t owed, input logic rsp,
                                      input logic [PSN_W-1:0] psn);
    owed_t                  next;
    logic  [OWED_SLOTS-1:0] hit;
    next = owed;
    hit  = owed_match(owed, rsp, psn);
    for (int i = 0; i < OWED_SLOTS; i++) if (hit[i]) next.slot[i].valid = 1'b0;
    return next;
  endfunction

  always_comb begin
    owed_t                  mid;
    logic  [OWED_SLOTS-1:0] hit;
    logic                   full;
    logic                   sent_in_window;
    logic                   far_done;
    s1_owed_new = s1_owed;
    s1_nak_set = 1'b0;
    s1_overflow = 1'b0;
    mid = s1_owed;
    hit = '0;
    full = 1'b0;
    sent_in_window = 1'b0;
    far_done = 1'b0;

    unique case (s1_op)
      STEP_FILL, STEP_GATHER: s1_owed_new = '0;

      STEP_CHECK: begin
        if (s1_result == CHK_NEW) begin
          mid = owed_take(s1_owed, s1_rsp, s1_psn);
          if (s1_rsp && s1_owed.rsp_far_valid && s1_owed.rsp_far_psn == s1_psn)
            mid.rsp_far_valid = 1'b0;
          if (!s1_rsp && s1_owed.far_valid && s1_owed.far_psn == s1_psn) mid.far_valid = 1'b0;
          s1_owed_new = mid;

          if (s1_lost) begin
            s1_nak_set = 1'b1;
            if (s1_rsp && s1_rsp_pred_offset < PSN_W'(RSP_WINDOW)) begin
              s1_owed_new = owed_put(mid, 1'b1, s1_pred, 2'(NAK_LOST), full);
              s1_overflow = full;
            end else if (s1_rsp) begin
              if (!mid.rsp_far_valid || s1_rsp_pred_offset < s1_rsp_far_offset) begin
                s1_owed_new.rsp_far_valid = 1'b1;
                s1_owed_new.rsp_far_psn   = s1_pred;
              end
            end else if (s1_pred_offset < PSN_W'(WINDOW)) begin
              s1_owed_new = owed_put(mid, 1'b0, s1_pred, 2'(NAK_LOST), full);
              s1_overflow = full;
            end else if (!mid.far_valid || s1_pred_offset < s1_far_offset) begin
              s1_owed_new.far_valid = 1'b1;
              s1_owed_new.far_psn   = s1_pred;
            end
          end
        end else if (s1_result == CHK_RETRY) begin
          s1_nak_set  = 1'b1;
          s1_owed_new = owed_put(s1_owed, s1_rsp, s1_psn, 2'(NAK_RETRY_LATER), full);
          s1_overflow = full;
        end
      end

      STEP_PLACED: begin
        if (s1_refuse && s1_in_window) begin
          s1_nak_set  = 1'b1;
          s1_owed_new = owed_put(s1_owed, 1'b0, s1_psn, owed_code(s1_refuse_reason), full);
          s1_overflow = full;
        end
      end

      STEP_NAK: begin
        if (s1_in_window) begin
          s1_nak_set  = 1'b1;
          s1_owed_new = owed_put(s1_owed, 1'b0, s1_psn, owed_code(s1_reason), full);
          s1_overflow = full;
        end
      end

      // The reported NAK is done. A refusal that replaced a reported lost NAK is done as well,
      // because the resend that lost NAK asks for also answers the refusal. A refusal that
      // replaced another refusal after the read is still owed. A NAK for the reported PSN that
      // came after the take was merged into the same place, and keeps it with its own reason.
      // A reported far PSN that a later lost NAK put into a place of the window is owed there.
      STEP_ACKSENT: begin
        if (s1_sent_match && s1_sent_nak) begin
          hit = owed_match(s1_owed, s1_sent_nak_rsp, s1_sent_nak_psn);
          sent_in_window = s1_sent_nak_rsp ? (s1_rsp_sent_offset < PSN_W'(RSP_WINDOW)) :
              (s1_sent_offset < PSN_W'(WINDOW));
          far_done = !s1_sent_renew || (sent_in_window && hit != '0);
          if (s1_sent_nak_rsp) begin
            if (far_done && s1_owed.rsp_far_valid && s1_owed.rsp_far_psn == s1_sent_nak_psn)
              s1_owed_new.rsp_far_valid = 1'b0;
          end else begin
            if (far_done && s1_owed.far_valid && s1_owed.far_psn == s1_sent_nak_psn)
              s1_owed_new.far_valid = 1'b0;
          end
          if (sent_in_window) begin
            for (int i = 0; i < OWED_SLOTS; i++) begin
              if (hit[i] && (s1_sent_reason == NAK_LOST || s1_owed.slot[i].reason == owed_code(
                      s1_sent_reason
                  ))) begin
                if (!s1_sent_renew) s1_owed_new.slot[i].valid = 1'b0;
                else if (s1_sent_renew_lost) s1_owed_new.slot[i].reason = 2'(NAK_LOST);
              end
            end
          end
        end
      end

      default: ;
    endcase
  end

  // Refused PSNs whose NAK has gone, seen from the cumulative point. A request retry-later NAK
  // waits behind the first of them.
  logic [WINDOW-1:0] s1_gone_rotated;

  always_comb begin
    logic [WINDOW-1:0] owed_at;
    logic [WINDOW-1:0] gone;
    owed_at = '0;
    for (int i = 0; i < OWED_SLOTS; i++) begin
      if (s1_owed_new.slot[i].valid && !s1_owed_new.slot[i].rsp)
        owed_at[s1_owed_new.slot[i].psn] = 1'b1;
    end
    gone = s1_placed & ~s1_received & ~owed_at;
    s1_gone_rotated = WINDOW'({gone, gone} >> s1_epsn[WINDOW_W-1:0]);
  end

  // Stage 2: head and passed slots
  owed_t              s2_owed;
  logic  [WINDOW-1:0] s2_gone_rotated;
  logic               s2_full;

  always_ff @(posedge clk) begin
    s2_owed <= s1_owed_new;
    s2_gone_rotated <= s1_gone_rotated;
    s2_full <= s1_overflow && (s1_op != STEP_NONE);
  end

  assign s2_overflow = s2_full && (s2_op != STEP_NONE);
  assign s2_head = owed_head(s2_owed, s2_epsn, s2_resp_epsn, first_one_256(s2_gone_rotated));

  // An advance passes only placed PSNs, and no placed PSN is owed, so this clears nothing unless
  // the invariant breaks. It keeps a slot from naming a PSN of the next lap of the window.
  always_comb begin
    logic [7:0] offset;
    offset  = '0;
    owed_wr = s2_owed;
    if (s2_op == STEP_PLACED) begin
      for (int i = 0; i < OWED_SLOTS; i++) begin
        if (s2_owed.slot[i].rsp) begin
          offset = {
            3'b000, 5'(s2_owed.slot[i].psn[RSP_WINDOW_W-1:0] - s2_resp_epsn[RSP_WINDOW_W-1:0])
          };
          if (9'(offset) < 9'(s2_rsp_span)) owed_wr.slot[i].valid = 1'b0;
        end else begin
          offset = s2_owed.slot[i].psn - s2_epsn[7:0];
          if (9'(offset) < s2_span) owed_wr.slot[i].valid = 1'b0;
        end
      end
    end
  end

endmodule
