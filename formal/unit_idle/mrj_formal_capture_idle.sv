// Capture flush: idle within 64 cycles of an abort, with passes only during a
// job and no capture started during a job, with the abort or before the abort's
// result

`include "mrj_formal.svh"
`include "mrj_formal_flush.svh"

module mrj_formal_capture_idle
  import mrj_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    job_start_i,
    input logic                    abort_i,
    input job_desc_t               job_next_i,
    input logic                    sample_valid_i,
    input logic      [SampleW-1:0] sample_i,
    input logic                    cap_start_i,
    input logic      [CapLenW-1:0] cap_len_i,
    input logic                    pass_valid_i,
    input pass_cmd_t               pass_i,
    input logic                    line_ready_i,
    input logic                    acc_ready_i,
    input logic                    dump_done_i
);

  `MRJ_RESET_FIRST

  logic pass_ready;
  logic pass_fire;
  rep_t rep;
  logic idle;

  assign pass_fire = pass_valid_i && pass_ready;

  `MRJ_FLUSH_CHECK(idle)

  `MRJ_ASSUME(QuietOutsideJob, job_on_q || !pass_valid_i)
  `MRJ_ASSUME(NoCaptureInFlush, !flushing_q || !cap_start_i)
  `MRJ_ASSUME(NoCaptureInJob, !job_on_q || !cap_start_i)
  `MRJ_ASSUME(OneCommand, !cap_start_i || !abort_i)

  cap_status_t cap_status;
  mrj_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job),
      .job_start_i   (job_start_i),
      .abort_i       (abort_i),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .cap_start_i   (cap_start_i),
      .cap_len_i     (cap_len_i),
      .cap_status_o  (cap_status),
      .pass_valid_i  (pass_fire),
      .pass_ready_o  (pass_ready),
      .pass_i        (pass_i),
      .line_ready_i  (line_ready_i),
      .acc_ready_i   (acc_ready_i),
      .rep_o         (rep),
      .dump_done_i   (dump_done_i),
      .idle_o        (idle)
  );

  // No replayed sample after the abort, so wipe-off stays quiet
  `MRJ_PROVE(QuietAfterAbort, !rst_ni || !flushing_q || !rep.valid)

  logic unused_outputs;

  assign unused_outputs = ^{cap_status, rep};

endmodule
