// Simulation of the noncoherent accumulation harness. Words come in frame order
// or, in bursts, as one word repeated back to back, and a small power range
// with large FFT outputs makes the sums clamp.

module tb_formal_noncoh;
  import mrj_pkg::*;

  localparam int unsigned WordSelW = FftPosW - 1;
  localparam int unsigned MinChecks = 2000;
  localparam int unsigned MinRepeats = 50;
  localparam int unsigned Watchdog = 400_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  logic                       job_start = 1'b0;
  logic                       abort = 1'b0;
  job_desc_t                  job_next = '0;
  logic                       blk_valid = 1'b0;
  blk_cmd_t                   blk = '0;
  logic                       in_valid = 1'b0;
  logic        [ BranchW-1:0] in_branch = '0;
  logic        [WordSelW-1:0] in_word = '0;
  logic signed [    FftW-1:0] in_re = '0;
  logic signed [    FftW-1:0] in_im = '0;
  logic        [ FftExpW-1:0] in_exp = '0;
  logic                       in_pass_last = 1'b0;
  logic                       res_ready = 1'b1;
  logic        [ NcAddrW-1:0] watch = '0;

  mrj_formal_noncoh u_harness (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (job_start),
      .abort_i       (abort),
      .job_next_i    (job_next),
      .blk_valid_i   (blk_valid),
      .blk_i         (blk),
      .in_valid_i    (in_valid),
      .in_branch_i   (in_branch),
      .in_word_i     (in_word),
      .in_re_i       (in_re),
      .in_im_i       (in_im),
      .in_exp_i      (in_exp),
      .in_pass_last_i(in_pass_last),
      .res_ready_i   (res_ready),
      .watch_i       (watch)
  );

  // Every RAM write as the sum of the last write to that word and the new power,
  // checked here for all words against a full model of the RAM
  localparam int unsigned HalfW = CellW;

  logic [2*HalfW-1:0] model_q            [NcWords];
  logic [NcWords-1:0] model_known_q = '0;
  logic [2*HalfW-1:0] model_expected;
  logic               model_checked;
  logic               power_valid;
  logic               power_first;
  logic [NcAddrW-1:0] power_addr;
  logic [2*HalfW-1:0] power_word;

  assign power_valid = u_harness.power_valid && !abort;
  assign power_first = u_harness.power_first;
  assign power_addr  = u_harness.power_addr;
  assign power_word  = u_harness.power_word;

  // A write in this very cycle is the newest value of its word
  logic [2*HalfW-1:0] model_old;
  logic               model_old_known;

  always_comb begin
    model_old       = model_q[power_addr];
    model_old_known = model_known_q[power_addr];
    if (u_harness.ram_write && u_harness.ram_addr == power_addr) begin
      model_old       = u_harness.ram_wdata;
      model_old_known = 1'b1;
    end
    for (int half = 0; half < 2; half++) begin
      logic [HalfW:0] sum;
      sum = {1'b0, power_first ? HalfW'(0) : model_old[half*HalfW+:HalfW]} +
            {1'b0, power_word[half*HalfW+:HalfW]};
      model_expected[half*HalfW+:HalfW] = sum[HalfW] ? '1 : sum[HalfW-1:0];
    end
    model_checked = power_first || model_old_known;
  end

  // The word of the power stage is written in the next cycle with the model's sum,
  // except for the edge bin, which may only shrink
  logic edge_word;

  assign edge_word = u_harness.power_last && power_addr[WordSelW-1:0] == '0 &&
                     32'(job_next.freq_step_bins) == fft_points(
      job_next.fft_size
  );

  AccumulatedWord :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   power_valid && model_checked |=>
                   u_harness.ram_write && u_harness.ram_addr == $past(
      power_addr
  ) && u_harness.ram_wdata[HalfW-1:0] == $past(
      model_expected[HalfW-1:0]
  ) && ($past(
      edge_word
  ) ? u_harness.ram_wdata[2*HalfW-1:HalfW] <= $past(
      model_expected[2*HalfW-1:HalfW]
  ) : u_harness.ram_wdata[2*HalfW-1:HalfW] == $past(
      model_expected[2*HalfW-1:HalfW]
  )))
  else $fatal(1, "TEST FAILED: noncoherent word lost an update");

  NoStrayWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_harness.ram_write |-> $past(
      power_valid
  ))
  else $fatal(1, "TEST FAILED: RAM written without a word from the power stage");

  int unsigned checks = 0;
  int unsigned repeats = 0;
  int unsigned cycles = 0;
  logic [NcAddrW-1:0] last_addr_q = '0;

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (rst_ni && u_harness.ram_write) begin
      model_q[u_harness.ram_addr]       <= u_harness.ram_wdata;
      model_known_q[u_harness.ram_addr] <= 1'b1;
      last_addr_q                       <= u_harness.ram_addr;
      if (model_known_q[u_harness.ram_addr]) begin
        checks <= checks + 1;
      end
      if (u_harness.ram_addr == last_addr_q) begin
        repeats <= repeats + 1;
      end
    end
  end

  // Idle within 64 cycles of an abort, unless a job starts first
  IdleAfterAbort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   abort |-> ##[1:64] (u_harness.idle || job_start))
  else $fatal(1, "TEST FAILED: not idle 64 cycles after an abort");

  // Stimulus: jobs of random words with first-pass flags from the commands. An
  // abort stops the stream, and the next job starts once the unit is idle.
  int unsigned points;
  int unsigned burst;
  int unsigned jobs = 0;
  logic        started = 1'b0;
  logic        launched = 1'b0;

  // Valid and payload are held until taken, as the senders do
  logic        in_taken = 1'b0;
  logic        blk_taken = 1'b0;

  always @(posedge clk_i) begin
    in_taken  <= in_valid && u_harness.in_ready;
    blk_taken <= blk_valid && u_harness.blk_ready;
  end

  logic abort_q = 1'b0;

  always @(posedge clk_i) begin
    abort_q <= abort;
  end

  always @(negedge clk_i) begin
    abort     = started && $urandom_range(0, 3000) == 0;
    res_ready = $urandom_range(0, 1);
    if (job_start) begin
      job_start = 1'b0;
      started   = 1'b1;
    end else if (abort_q) begin
      started = 1'b0;
    end else if (launched && !started && u_harness.idle) begin
      job_start = 1'b1;
      jobs      = jobs + 1;
    end
    if (!blk_valid || blk_taken || abort_q) begin
      blk_valid          = started && $urandom_range(0, 3) != 0;
      blk                = '0;
      blk.first_pass     = $urandom_range(0, 4) == 0;
      blk.last_pass      = $urandom_range(0, 4) == 0;
      blk.point          = PointW'($urandom_range(0, 3));
      blk.valid_branches = BranchCountW'($urandom_range(0, NumBranches));
    end
    if (!in_valid || in_taken || abort_q) begin
      in_valid = started && $urandom_range(0, 3) != 0;
      if (burst == 0 && $urandom_range(0, 30) == 0) begin
        burst = $urandom_range(2, 12);
      end
      if (burst != 0) begin
        burst = burst - 1;
      end else begin
        in_branch = BranchW'($urandom);
        in_word   = WordSelW'($urandom_range(0, points / 2 - 1));
      end
      in_re        = FftW'($urandom);
      in_im        = FftW'($urandom);
      in_exp       = FftExpW'($urandom_range(0, 7));
      in_pass_last = $urandom_range(0, 7) == 0;
    end
  end

  // RAM contents start as random values, as after power-up
  initial begin
    for (int word = 0; word < NcWords; word++) begin
      u_harness.u_noncoh.u_ram.g_masked.u_ram.g_flops.mem_q[word] = $urandom;
    end
    for (int word = 0; word < NumBranches; word++) begin
      u_harness.u_noncoh.u_edge.g_masked.u_ram.g_flops.mem_q[word] = CellW'($urandom);
    end
  end

  initial begin
    job_next                = '0;
    job_next.fft_size       = fft_size_e'($urandom_range(0, 2));
    points                  = fft_points(job_next.fft_size);
    job_next.freq_step_bins = PointW'($urandom_range(0, 1) ? points : 2);
    job_next.nc_shift       = 5'($urandom_range(0, 2));
    job_next.code_len       = 14'd1023;
    burst                   = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    launched = 1'b1;
    wait ((checks >= MinChecks && repeats >= MinRepeats) || cycles >= Watchdog);
    if (checks < MinChecks || repeats < MinRepeats) begin
      $display("TEST FAILED: %0d accumulated words, %0d repeated, in %0d cycles", checks, repeats,
               cycles);
      $fatal(1);
    end
    $display("%0d accumulated words, %0d repeated back to back, %0d jobs", checks, repeats, jobs);
    $display("TEST PASSED");
    $finish;
  end

endmodule
