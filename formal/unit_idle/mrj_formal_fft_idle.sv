// FFT flush: idle within 64 cycles of an abort, with frames only during a job

`include "mrj_formal.svh"
`include "mrj_formal_flush.svh"

module mrj_formal_fft_idle
  import mrj_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      job_start_i,
    input logic      abort_i,
    input job_desc_t job_next_i,
    input logic      in_valid_i,
    input fft_in_t   in_i,
    input logic      out_ready_i
);

  `MRJ_RESET_FIRST

  logic     in_ready;
  logic     out_valid;
  fft_out_t out_data;
  logic     idle;

  `MRJ_FLUSH_CHECK(idle)

  `MRJ_ASSUME(QuietOutsideJob, job_on_q || !in_valid_i)

  mrj_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job),
      .job_start_i(job_start_i),
      .abort_i    (abort_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_data),
      .sat_o      (),
      .idle_o     (idle)
  );

  // No output after the abort, so noncoh stays quiet
  `MRJ_PROVE(QuietAfterAbort, !rst_ni || !flushing_q || !out_valid)

  logic unused_outputs;

  assign unused_outputs = ^{in_ready, out_valid, out_data};

endmodule
