// Timing checks on every code generator and residue builder instance

bind mrj_codegen mrj_fe_codegen_checks u_fe_codegen_checks (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_i           (job_i),
    .job_start_i     (job_start_i),
    .abort_i         (abort_i),
    .pass_valid_i    (pass_valid_i),
    .pass_i          (pass_i),
    .pass_ready_i    (pass_ready_o),
    .line_ready_i    (line_ready_o),
    .step_i          (step_i),
    .table_building_i(table_building_o)
);

bind mrj_codegen_residue mrj_fe_residue_checks u_fe_residue_checks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .weil_start_i (weil_start_i),
    .weil_prime_i (weil_prime_i),
    .abort_i      (abort_i),
    .table_prime_i(table_prime_o),
    .table_valid_i(table_valid_o),
    .building_i   (building_o)
);
