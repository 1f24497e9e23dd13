// FFT harness: frames as the reader sends them, free output ready, one FFT size a trace

`include "mrj_formal.svh"

module mrj_formal_be_fft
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

  job_desc_t job_q;
  job_desc_t job;

  assign job = job_start_i ? job_next_i : job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_start_i) begin
      job_q <= job_next_i;
    end
  end

  // One FFT size for the whole trace
  `MRJ_ASSUME(OneSize, !job_start_i || (job_next_i.fft_size == `MRJ_BE_FFT_SIZE))

  logic     in_ready;
  logic     out_valid;
  fft_out_t out_data;
  logic     idle;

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
      .idle_o     (idle)
  );

  mrj_be_fft_check u_check (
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
      .out_o      (out_data)
  );

  logic unused_outputs;

  assign unused_outputs = ^{idle, formal_first_q};

endmodule
