// Pass timing checks on every correlator instance

bind mrj_corr mrj_fe_corr_checks u_fe_corr_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .pass_valid_i(pass_valid_i),
    .pass_ready_i(pass_ready_o),
    .acc_ready_i (acc_ready_o),
    .mix_i       (mix_i),
    .dump_done_i (dump_done_o),
    .slot_free_i (occupancy < slot_limit)
);
