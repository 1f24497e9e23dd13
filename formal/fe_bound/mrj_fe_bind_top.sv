// Replay checks across capture, wipe-off, code generator and corr in the top level

bind mrj_top mrj_fe_replay_checks u_fe_replay_checks (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .job_start_i (job_start),
    .abort_i     (abort),
    .pass_valid_i(pass_fire),
    .pass_i      (pass),
    .line_ready_i(line_ready),
    .acc_ready_i (acc_ready),
    .dump_done_i (dump_done),
    .mix_i       (mix),
    .step_i      (step)
);
