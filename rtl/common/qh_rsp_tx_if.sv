// Response packet jobs from qh_resp to qh_tx, and the end of each job
interface qh_rsp_tx_if;
  import qh_pkg::*;

  logic                          job_valid;
  logic                          job_ready;
  qh_rsp_job_t                   job;

  // One report per job, when its packet starts on a path or fails to build; never back-pressured
  logic                          end_valid;
  logic        [RSP_ENTRY_W-1:0] end_entry;
  logic                          end_failed;
  logic        [      PSN_W-1:0] end_psn;
  logic                          end_retrans;

  modport resp(
      output job_valid, job,
      input job_ready, end_valid, end_entry, end_failed, end_psn, end_retrans
  );
  modport tx(
      input job_valid, job,
      output job_ready, end_valid, end_entry, end_failed, end_psn, end_retrans
  );
endinterface
