// Simulation of the top-level harness: one job, aborted at a random cycle on
// most seeds, with random samples

module tb_formal_top;
  import mrj_pkg::*;

  localparam int unsigned JobBound = 400;
  localparam int unsigned AbortBound = 256;
  localparam int unsigned Watchdog = 4000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  logic [SampleW-1:0] sample = '0;
  logic               abort_req = 1'b0;

  mrj_formal_top #(
      .SegCount  (1),
      .Repeats   (1),
      .JobBound  (JobBound),
      .AbortBound(AbortBound)
  ) u_harness (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sample_i   (sample),
      .abort_req_i(abort_req)
  );

  // The bounds as concurrent assertions
  JobEnds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.job_start |-> ##[1:JobBound] u_harness.result_write)
  else $fatal(1, "TEST FAILED: no result within %0d cycles of the job start", JobBound);

  AbortEnds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.abort_access && u_harness.job_running |->
                   ##[1:AbortBound] u_harness.result_write)
  else $fatal(1, "TEST FAILED: no result within %0d cycles of the abort", AbortBound);

  // Every unit is idle within 64 cycles of the abort it receives, unless a job
  // start, a capture start or another abort comes first (AbortReachesIdle)
  UnitsIdleAfterAbort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.u_top.abort |-> ##[1:64] (u_harness.u_top.units_idle ||
                   u_harness.u_top.new_work))
  else $fatal(1, "TEST FAILED: units not idle 64 cycles after the abort");

  OneResult :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_harness.result_write |=> always !u_harness.result_write)
  else $fatal(1, "TEST FAILED: a second result");

  // Abort at a random cycle of the job, or not at all
  int unsigned cycles = 0;
  int unsigned abort_at;
  int unsigned start_at = 0;
  int unsigned result_at = 0;
  int unsigned aborted_at = 0;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (u_harness.job_start) begin
      start_at <= cycles;
    end
    if (u_harness.result_write) begin
      result_at <= cycles;
    end
    if (u_harness.abort_access && u_harness.job_running) begin
      aborted_at <= cycles;
    end
  end

  always @(negedge clk_i) begin
    sample    = SampleW'($urandom);
    abort_req = (cycles >= abort_at);
  end

  initial begin
    abort_at = $urandom_range(0, 3) == 0 ? Watchdog : $urandom_range(40, 420);
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    wait (result_at != 0 || cycles >= Watchdog);
    repeat (20) @(negedge clk_i);
    if (result_at == 0) begin
      $display("TEST FAILED: no result in %0d cycles", cycles);
      $fatal(1);
    end
    if (aborted_at != 0) begin
      $display(
          "job start at cycle %0d, aborted %0d cycles later, result %0d cycles after the abort",
          start_at, aborted_at - start_at, result_at - aborted_at);
    end else begin
      $display("job start at cycle %0d, result %0d cycles later", start_at, result_at - start_at);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
