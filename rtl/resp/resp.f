rtl/resp/qh_resp_intake.sv
rtl/resp/qh_resp_start.sv
rtl/resp/qh_resp_jobs.sv
rtl/resp/qh_resp_atomic.sv
rtl/resp/qh_resp.sv
