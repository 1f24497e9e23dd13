// Replay timing checks on every capture instance

bind mrj_capture mrj_fe_capture_checks u_fe_capture_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .pass_valid_i(pass_valid_i),
    .pass_ready_i(pass_ready_o),
    .cap_start_i (cap_start_i),
    .cap_busy_i  (cap_busy_q),
    .line_ready_i(line_ready_i),
    .acc_ready_i (acc_ready_i),
    .dump_done_i (dump_done_i),
    .rep_i       (rep_o)
);
