// Retransmission, backoff and pacing times of the entry in the decide stage
module qh_rel_timers
  import qh_pkg::*;
  import qh_rel_pkg::*;
(
    input qh_cfg_t                   cfg,
    input logic      [ TIME_W-1:0]   now,
    input logic      [ TIME_W-1:0]   progress_at,
    input logic      [ TIME_W-1:0]   refused_at,
    input logic      [ TIME_W-1:0]   sent_at,
    input logic      [       15:0]   pace_gap,
    input logic      [  PSN_W-1:0]   una,
    input logic      [  PSN_W-1:0]   sent_next,
    input logic      [  PSN_W-1:0]   err_psn,
    input logic                      error,
    input logic      [COUNT_W-1:0]   cnt,
    input logic                      waiting_found,

    output logic [TIME_W-1:0] retry_elapsed,
    output logic [TIME_W-1:0] refused_elapsed,
    output logic [TIME_W-1:0] pace_elapsed,
    output logic              una_open,
    output logic              retry_armed,
    output logic              retry_due,
    output logic              refused_over,
    output logic              pace_over
);

  // In error the timer still covers the packets before the failed one, which must be acknowledged
  // for the earlier messages to complete
  logic una_before_error;

  assign retry_elapsed = now - progress_at;
  assign refused_elapsed = now - refused_at;
  assign pace_elapsed = now - sent_at;

  assign una_open = psn_lt(una, sent_next);
  assign una_before_error = una_open && psn_lt(una, err_psn);
  assign retry_armed = (cnt != '0) &&
      (error ? una_before_error : (una_open || waiting_found));
  assign retry_due = retry_armed && (retry_elapsed >= cfg.retry_timeout);
  assign refused_over = (refused_elapsed >= TIME_W'(cfg.backoff));
  assign pace_over = (pace_elapsed >= TIME_W'(pace_gap));

endmodule
