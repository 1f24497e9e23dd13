// Simulation of the correlator harness with segments of exactly M samples

module tb_formal_corr;
  import mrj_pkg::*;

  localparam int unsigned MinPasses = 40;
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned DumpLimit = 400;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // Stimulus
  logic                          job_start;
  logic                          abort;
  job_desc_t                     job_next;
  logic                          pass_valid;
  logic                          sample;
  logic                          seg_last;
  logic                          stale;
  logic                          stale_last;
  logic signed [       MixW-1:0] mix_re;
  logic signed [       MixW-1:0] mix_im;
  logic        [NumBranches-1:0] replica;
  logic                          rd_cmd_valid;
  logic                          fft_ready;

  mrj_formal_corr #(
      .MinSamples(MinSegLen)
  ) u_harness (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start),
      .abort_i       (abort),
      .job_next_i    (job_next),
      .pass_valid_i  (pass_valid),
      .sample_i      (sample),
      .seg_last_i    (seg_last),
      .stale_i       (stale),
      .stale_last_i  (stale_last),
      .mix_re_i      (mix_re),
      .mix_im_i      (mix_im),
      .replica_i     (replica),
      .rd_cmd_valid_i(rd_cmd_valid),
      .fft_ready_i   (fft_ready)
  );

  // The property as concurrent assertions
  logic write;
  logic done;
  logic hold;
  logic restart;

  assign write   = u_harness.wr_en;
  assign done    = u_harness.dump_done;
  assign hold    = u_harness.env_hold;
  assign restart = job_start || abort;

  WriteOnceInPlace :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write |-> hold && u_harness.wr_placed == '1 &&
                             (u_harness.wr_again | u_harness.wr_clash) == '0)
  else $fatal(1, "TEST FAILED: bank write outside its entry or repeated");

  DoneAfterEveryEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done |-> hold && u_harness.seg_complete == '1)
  else $fatal(1, "TEST FAILED: dump done before every entry was written");

  DumpEnds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.seg_last && !restart |-> ##[1:DumpLimit] (done || restart))
  else $fatal(1, "TEST FAILED: dump never ended");

  OneDonePerSegment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !done)
  else $fatal(1, "TEST FAILED: two dump-done pulses for one segment");

  IdleAfterAbort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   abort |-> ##[1:64] (u_harness.idle || job_start))
  else $fatal(1, "TEST FAILED: not idle 64 cycles after an abort");

  // Random jobs
  int unsigned seg_len;
  int unsigned count = 0;
  int unsigned passes = 0;
  int unsigned aborts = 0;
  int unsigned cycles = 0;

  task automatic new_job();
    job_next           = '0;
    job_next.seg_count = SegCountW'($urandom_range(1, MaxSegs));
    job_next.fft_size  = fft_size_e'($urandom_range(0, 2));
    job_next.coh_shift = 4'($urandom_range(0, 8));
    seg_len            = $urandom_range(MinSegLen, MinSegLen + 40);
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles <= cycles + 1;
      if (u_harness.sample) begin
        count <= seg_last ? 0 : count + 1;
      end
      if (restart) begin
        count <= 0;
      end
      if (u_harness.pass_end) begin
        passes <= passes + 1;
      end
    end
  end

  always @(negedge clk_i) begin
    job_start    = 1'b0;
    abort        = 1'b0;
    stale        = $urandom_range(0, 1);
    stale_last   = $urandom_range(0, 1);
    pass_valid   = $urandom_range(0, 3) != 0;
    sample       = $urandom_range(0, 7) != 0;
    seg_last     = (count == seg_len - 1);
    mix_re       = MixW'($urandom_range(0, 18)) - MixW'(9);
    mix_im       = MixW'($urandom_range(0, 18)) - MixW'(9);
    replica      = NumBranches'($urandom);
    rd_cmd_valid = $urandom_range(0, 1);
    fft_ready    = $urandom_range(0, 3) != 0;
    if (rst_ni && u_harness.env_idle && $urandom_range(0, 20) == 0) begin
      new_job();
      job_start = 1'b1;
    end else if (rst_ni && $urandom_range(0, 3000) == 0) begin
      abort  = 1'b1;
      aborts = aborts + 1;
    end
  end

  initial begin
    new_job();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    wait (passes >= MinPasses || cycles >= Watchdog);
    if (passes < MinPasses) begin
      $display("TEST FAILED: %0d passes in %0d cycles", passes, cycles);
      $fatal(1);
    end
    $display("%0d passes, %0d aborts", passes, aborts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
