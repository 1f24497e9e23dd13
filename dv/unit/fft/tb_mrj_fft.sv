// Testbench of mrj_fft against the files written by gen_cases.py

module tb_mrj_fft;
  import mrj_pkg::*;

  localparam int unsigned MemDepth = 1 << 16;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned AbortIdleLimit = 64;
  localparam real SqnrMin = 35.0;
  localparam real RefScale = 256.0;

  localparam logic [3:0] OpJob = 4'd1;
  localparam logic [3:0] OpPoint = 4'd2;
  localparam logic [3:0] OpWait = 4'd3;
  localparam logic [3:0] OpAbort = 4'd4;
  localparam logic [3:0] OpRestart = 4'd5;
  localparam logic [3:0] OpEnd = 4'd15;
  localparam logic [63:0] Sentinel = '1;

  logic clk_i;
  logic rst_ni;
  job_desc_t job;
  logic job_start;
  logic abort;
  logic in_valid;
  logic in_ready;
  fft_in_t in_point;
  logic out_valid;
  logic out_ready;
  fft_out_t out_point;
  logic sat;
  logic idle;

  logic [63:0] commands[MemDepth];
  logic [63:0] expected[MemDepth];
  logic [63:0] reference[MemDepth];

  string cases;
  int unsigned seed;
  int unsigned gap_pct;
  int unsigned stall_pct;
  bit rate_check;

  int unsigned cycle;
  int unsigned last_activity;
  int unsigned exp_index;
  int unsigned outputs_checked;
  bit aborted;
  int unsigned current_job;
  bit in_job;
  int unsigned points_sent;
  int unsigned points_done;
  bit checker_seeded;

  real signal_power[3];
  real error_power[3];
  int unsigned sqnr_points[3];

  mrj_fft u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job),
      .job_start_i(job_start),
      .abort_i    (abort),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_point),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_point),
      .sat_o      (sat),
      .idle_o     (idle)
  );

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = !clk_i;
  end

  // Watchdog
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      fail("cycle limit reached");
    end
    if (cycle - last_activity > StallLimit) begin
      fail($sformatf("no progress for %0d cycles at expected output %0d", StallLimit, exp_index));
    end
  end

  // Output checker, deciding at the falling edge what the next rising edge takes
  function automatic int unsigned job_of(input logic [63:0] word);
    return int'(word[62:56]);
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (!checker_seeded) begin
        void'($urandom(seed + 1));
        checker_seeded = 1'b1;
      end
      out_ready = ($urandom_range(99) >= stall_pct);
      #1;
      if (out_valid && out_ready) begin
        check_output();
      end
    end
  end

  task automatic check_output();
    logic [63:0] want;
    int size_index;
    real ref_re;
    real ref_im;
    real got_re;
    real got_im;
    want = expected[exp_index];
    last_activity = cycle;
    if (aborted) begin
      fail($sformatf("output after abort: %h", out_point));
    end
    if (want == Sentinel || job_of(want) != current_job % 128) begin
      fail($sformatf("unexpected output %h (next expected %h)", out_point, want));
    end
    if (out_point !== want[$bits(fft_out_t)-1:0]) begin
      fail($sformatf(
           "output %0d of job %0d: got re %0d im %0d pos %0d branch %0d exp %0d last %0b pass_last %0b, expected %h",
           exp_index,
           current_job,
           out_point.re,
           out_point.im,
           out_point.pos,
           out_point.branch,
           out_point.exp,
           out_point.last,
           out_point.pass_last,
           want[$bits(
               fft_out_t
           )-1:0]
           ));
    end
    if (want[63]) begin
      size_index = int'(want[55:54]);
      ref_re = real'($signed(reference[exp_index][63:32])) / RefScale;
      ref_im = real'($signed(reference[exp_index][31:0])) / RefScale;
      got_re = real'(out_point.re);
      got_im = real'(out_point.im);
      signal_power[size_index] += ref_re * ref_re + ref_im * ref_im;
      error_power[size_index] += (got_re - ref_re) ** 2 + (got_im - ref_im) ** 2;
      sqnr_points[size_index]++;
    end
    exp_index++;
    outputs_checked++;
    points_done++;
  endtask

  // idle_o may only be high when the job has nothing left inside
  always @(negedge clk_i) begin
    #2;
    if (rst_ni && in_job && !aborted && idle && points_sent > points_done) begin
      fail($sformatf("idle_o high with %0d points inside", points_sent - points_done));
    end
  end

  // Driver
  task automatic send_point(input logic [63:0] word);
    while ($urandom_range(
        99
    ) < gap_pct) begin
      in_valid = 1'b0;
      @(negedge clk_i);
    end
    in_valid = 1'b1;
    in_point = fft_in_t'(word[$bits(fft_in_t)-1:0]);
    forever begin
      #1;
      if (in_ready) begin
        @(negedge clk_i);
        break;
      end
      if (rate_check) begin
        fail($sformatf("in_ready_o low at cycle %0d with the output always ready", cycle));
      end
      @(negedge clk_i);
    end
    in_valid = 1'b0;
    last_activity = cycle;
    points_sent++;
  endtask

  function automatic bit job_outputs_pending();
    return expected[exp_index] != Sentinel && job_of(expected[exp_index]) == current_job % 128;
  endfunction

  task automatic wait_drain(input logic want_sat);
    while (job_outputs_pending()) begin
      @(negedge clk_i);
    end
    repeat (2) @(negedge clk_i);
    if (!idle) begin
      fail($sformatf("idle_o low after the last output of job %0d", current_job));
    end
    if (sat !== want_sat) begin
      fail($sformatf("saturation flag %b after job %0d, the model gives %b", sat, current_job,
                     want_sat));
    end
  endtask

  // Abort, or a new job start, while points are inside
  task automatic do_abort(input int unsigned delay, input bit restart);
    int unsigned waited;
    repeat (delay) @(negedge clk_i);
    if (restart) begin
      job_start = 1'b1;
    end else begin
      abort = 1'b1;
    end
    @(negedge clk_i);
    job_start = 1'b0;
    abort = 1'b0;
    aborted = 1'b1;
    waited = 0;
    while (!idle) begin
      if (waited == AbortIdleLimit) begin
        fail("idle_o not high 64 cycles after abort or job start");
      end
      waited++;
      @(negedge clk_i);
    end
    if (sat !== 1'b0) begin
      fail("saturation flag kept after an abort or job start");
    end
    // Drop what the aborted job still owed
    while (job_outputs_pending()) begin
      exp_index++;
    end
    repeat (8) @(negedge clk_i);
  endtask

  task automatic start_job(input logic [1:0] size_code);
    if (!idle) begin
      fail("job starts while the unit is not idle");
    end
    job = '0;
    job.fft_size = fft_size_e'(size_code);
    job.repeats = 8'd1;
    job_start = 1'b1;
    @(negedge clk_i);
    job_start = 1'b0;
    aborted = 1'b0;
    in_job = 1'b1;
    points_sent = 0;
    points_done = 0;
  endtask

  initial begin
    int unsigned index;
    logic [63:0] word;
    real sqnr;

    if (!$value$plusargs("cases=%s", cases)) begin
      fail("no +cases=DIR");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    rate_check = $test$plusargs("rate_check");
    void'($urandom(seed));

    for (int unsigned k = 0; k < MemDepth; k++) begin
      commands[k]  = {OpEnd, 60'd0};
      expected[k]  = Sentinel;
      reference[k] = '0;
    end
    $readmemh({cases, "/fft_cmd.hex"}, commands);
    $readmemh({cases, "/fft_exp.hex"}, expected);
    $readmemh({cases, "/fft_ref.hex"}, reference);
    if (commands[0][63:60] == OpEnd || expected[0] == Sentinel) begin
      fail("case files empty or not read");
    end

    cycle = 0;
    last_activity = 0;
    exp_index = 0;
    outputs_checked = 0;
    current_job = 0;
    in_job = 1'b0;
    aborted = 1'b0;
    points_sent = 0;
    points_done = 0;
    checker_seeded = 1'b0;
    job = '0;
    job_start = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    in_point = '0;
    out_ready = 1'b0;
    for (int k = 0; k < 3; k++) begin
      signal_power[k] = 0.0;
      error_power[k]  = 0.0;
      sqnr_points[k]  = 0;
    end

    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    index = 0;
    forever begin
      word = commands[index];
      index++;
      if (word[63:60] == OpEnd) begin
        break;
      end
      unique case (word[63:60])
        OpJob:   start_job(word[1:0]);
        OpPoint: send_point(word);
        OpWait: begin
          wait_drain(word[0]);
          current_job++;
        end
        OpAbort: begin
          do_abort(int'(word[7:0]), 1'b0);
          current_job++;
        end
        OpRestart: begin
          do_abort(int'(word[7:0]), 1'b1);
          current_job++;
        end
        default: fail($sformatf("bad command %h at %0d", word, index - 1));
      endcase
    end

    repeat (100) @(negedge clk_i);
    if (expected[exp_index] != Sentinel) begin
      fail($sformatf(
           "%0d outputs checked, expected output %0d never came", outputs_checked, exp_index));
    end

    for (int k = 0; k < 3; k++) begin
      if (sqnr_points[k] == 0 || error_power[k] <= 0.0) begin
        fail($sformatf("no SQNR measurement for N = %0d", 16 << k));
      end
      sqnr = 10.0 * $log10(signal_power[k] / error_power[k]);
      $display("SQNR N=%0d: %0.2f dB over %0d outputs (limit %0.1f dB)", 16 << k, sqnr,
               sqnr_points[k], SqnrMin);
      if (sqnr < SqnrMin) begin
        fail($sformatf("SQNR %0.2f dB below %0.1f dB for N = %0d", sqnr, SqnrMin, 16 << k));
      end
    end
    $display("%0d outputs checked bit-exact in %0d cycles", outputs_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
