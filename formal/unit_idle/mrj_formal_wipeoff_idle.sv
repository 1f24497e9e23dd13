// Wipe-off flush: idle within 64 cycles of an abort, with passes and samples
// only during a job

`include "mrj_formal.svh"
`include "mrj_formal_flush.svh"

module mrj_formal_wipeoff_idle
  import mrj_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      job_start_i,
    input logic      abort_i,
    input job_desc_t job_next_i,
    input logic      pass_valid_i,
    input pass_cmd_t pass_i,
    input rep_t      rep_i
);

  `MRJ_RESET_FIRST

  logic             pass_ready;
  logic             pass_fire;
  mix_t             mix;
  logic [StepW-1:0] step;
  logic             idle;

  assign pass_fire = pass_valid_i && pass_ready;

  `MRJ_FLUSH_CHECK(idle)

  `MRJ_ASSUME(QuietOutsideJob, job_on_q || (!pass_valid_i && !rep_i.valid))

  mrj_wipeoff u_wipeoff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (job),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .pass_ready_o(pass_ready),
      .pass_valid_i(pass_fire),
      .pass_i      (pass_i),
      .rep_i       (rep_i),
      .mix_o       (mix),
      .step_o      (step),
      .idle_o      (idle)
  );

  // No code step after the abort, and at most one mixed sample in the cycle
  // after it, which corr ignores
  `MRJ_PROVE(QuietAfterAbort,
             !rst_ni || !flushing_q || (step == '0 && (!mix.valid || flush_age_q == '0)))

  logic unused_outputs;

  assign unused_outputs = ^{mix, step};

endmodule
