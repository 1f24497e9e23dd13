// Stage checks on every wipe-off instance

bind mrj_wipeoff mrj_fe_wipeoff_checks u_fe_wipeoff_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .pass_ready_i(pass_ready_o),
    .rep_i       (rep_i),
    .mix_i       (mix_o),
    .step_i      (step_o)
);
