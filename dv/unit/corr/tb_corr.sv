// Correlator unit testbench against a generated case

`include "mrj_assert.svh"

module tb_corr;
  import mrj_pkg::*;

  localparam int unsigned StallLimit = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT
  job_desc_t                   job;
  logic                        job_start;
  logic                        abort;
  logic                        pass_ready;
  logic                        pass_valid;
  pass_cmd_t                   pass_cmd;
  logic                        acc_ready;
  mix_t                        mix;
  logic      [NumBranches-1:0] replica;
  logic                        dump_done;
  logic                        rd_cmd_valid;
  logic                        rd_cmd_ready;
  slot_cmd_t                   rd_cmd;
  logic                        fft_valid;
  logic                        fft_ready;
  fft_in_t                     fft;
  logic                        sat;
  logic                        idle;

  mrj_corr dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job),
      .job_start_i   (job_start),
      .abort_i       (abort),
      .pass_ready_o  (pass_ready),
      .pass_valid_i  (pass_valid),
      .pass_i        (pass_cmd),
      .acc_ready_o   (acc_ready),
      .mix_i         (mix),
      .replica_i     (replica),
      .dump_done_o   (dump_done),
      .rd_cmd_valid_i(rd_cmd_valid),
      .rd_cmd_ready_o(rd_cmd_ready),
      .rd_cmd_i      (rd_cmd),
      .fft_valid_o   (fft_valid),
      .fft_ready_i   (fft_ready),
      .fft_o         (fft),
      .sat_o         (sat),
      .idle_o        (idle)
  );

  // Case
  string       case_dir;
  int          stim_file;
  int          expect_file;
  int unsigned branches;
  int unsigned segments;
  int unsigned seg_len;
  int unsigned fft_code;
  int unsigned coh_shift;
  int unsigned passes;
  int unsigned ready_percent;
  int unsigned points;
  int unsigned min_pauses;
  int unsigned min_both_live;
  int unsigned max_bubbles;
  bit          two_slots;
  bit          pass_sat     [$];

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic load_case();
    int config_file;
    int count;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case= plusarg");
    end
    config_file = $fopen({case_dir, "/case.txt"}, "r");
    if (config_file == 0) begin
      fail({"cannot open ", case_dir, "/case.txt"});
    end
    count = $fscanf(
        config_file,
        "%d %d %d %d %d %d %d",
        branches,
        segments,
        seg_len,
        fft_code,
        coh_shift,
        passes,
        ready_percent
    );
    $fclose(config_file);
    if (count != 7) begin
      fail("case.txt does not hold seven fields");
    end
    if (branches != NumBranches) begin
      fail($sformatf("case has %0d branches, build has %0d", branches, NumBranches));
    end
    stim_file   = $fopen({case_dir, "/stim.hex"}, "r");
    expect_file = $fopen({case_dir, "/expect.hex"}, "r");
    if (stim_file == 0 || expect_file == 0) begin
      fail("cannot open stim.hex or expect.hex");
    end
    // Saturation flag of the reference after each pass
    config_file = $fopen({case_dir, "/sat.txt"}, "r");
    if (config_file == 0) begin
      fail({"cannot open ", case_dir, "/sat.txt"});
    end
    for (int unsigned pass_index = 0; pass_index < passes; pass_index++) begin
      int unsigned flag;
      if ($fscanf(config_file, "%d", flag) != 1) begin
        fail("sat.txt holds fewer flags than passes");
      end
      pass_sat.push_back(flag != 0);
    end
    $fclose(config_file);
    points = 16 << fft_code;
    two_slots = (segments <= 32);
    if (!$value$plusargs("min_pauses=%d", min_pauses)) begin
      min_pauses = 0;
    end
    if (!$value$plusargs("min_both_live=%d", min_both_live)) begin
      min_both_live = 0;
    end
    if (!$value$plusargs("max_bubbles=%d", max_bubbles)) begin
      max_bubbles = 0;
    end
  endtask

  // Progress watchdog
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned samples_driven;
  int unsigned points_seen;
  int unsigned progress_seen;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (samples_driven + points_seen != progress_seen) begin
      progress_seen <= samples_driven + points_seen;
      last_progress <= cycle;
    end else if (cycle - last_progress > StallLimit) begin
      fail($sformatf("no progress for %0d cycles at cycle %0d", StallLimit, cycle));
    end
  end

  // Front end: pass commands and the sample stream
  int unsigned dumps_seen;
  bit          stream_done;

  task automatic drive_pass(input int unsigned pass_index);
    int unsigned gap;
    int unsigned value_i;
    int unsigned value_q;
    logic [NumBranches-1:0] bits;
    mix_t next_mix;
    int count;

    while (!pass_ready) @(posedge clk_i);
    pass_valid <= 1'b1;
    pass_cmd   <= pass_cmd_t'({$urandom, $urandom, $urandom});
    @(posedge clk_i);
    pass_valid <= 1'b0;
    @(posedge clk_i);
    while (!acc_ready) @(posedge clk_i);

    for (int unsigned seg = 0; seg < segments; seg++) begin
      for (int unsigned sample = 0; sample < seg_len; sample ++) begin
        count = $fscanf(stim_file, "%h %h %h %h", gap, value_i, value_q, bits);
        if (count != 4) begin
          fail($sformatf("stim.hex short or malformed at pass %0d segment %0d", pass_index, seg));
        end
        repeat (gap) begin
          mix     <= '0;
          replica <= NumBranches'($urandom);
          @(posedge clk_i);
        end
        next_mix.valid     = 1'b1;
        next_mix.i         = MixW'(value_i);
        next_mix.q         = MixW'(value_q);
        next_mix.seg_last  = (sample == seg_len - 1);
        next_mix.pass_last = (sample == seg_len - 1) && (seg == segments - 1);
        mix     <= next_mix;
        replica <= bits;
        @(posedge clk_i);
        samples_driven++;
      end
      mix     <= '0;
      replica <= NumBranches'($urandom);
      while (!dump_done) @(posedge clk_i);
      @(posedge clk_i);
    end
  endtask

  // A first job of random passes that is aborted at a random cycle
  bit          aborted;
  bit          checking;
  bit          random_running;
  int unsigned abort_min;
  int unsigned abort_max;

  task automatic drive_random_passes();
    mix_t next_mix;
    random_running = 1'b1;
    while (!aborted) begin
      while (!pass_ready && !aborted) @(posedge clk_i);
      if (aborted) break;
      pass_valid <= 1'b1;
      @(posedge clk_i);
      pass_valid <= 1'b0;
      while (!acc_ready && !aborted) @(posedge clk_i);
      for (int unsigned seg = 0; seg < segments && !aborted; seg++) begin
        for (int unsigned sample = 0; sample < seg_len && !aborted; sample ++) begin
          next_mix.valid     = 1'b1;
          next_mix.i         = MixW'($urandom_range(0, 18) - 9);
          next_mix.q         = MixW'($urandom_range(0, 18) - 9);
          next_mix.seg_last  = (sample == seg_len - 1);
          next_mix.pass_last = (sample == seg_len - 1) && (seg == segments - 1);
          mix <= next_mix;
          replica <= NumBranches'({
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          });
          @(posedge clk_i);
        end
        mix <= '0;
        while (!dump_done && !aborted) @(posedge clk_i);
      end
    end
    mix <= '0;
    random_running = 1'b0;
  endtask

  task automatic run_aborted_job();
    int unsigned abort_cycle;
    int unsigned wait_cycles;
    abort_cycle = cycle + $urandom_range(abort_min, abort_max);
    job_start <= 1'b1;
    @(posedge clk_i);
    job_start <= 1'b0;
    fork
      drive_random_passes();
      issue_reads(1000, 1'b1);
    join_none
    while (cycle < abort_cycle) @(posedge clk_i);
    $display(
        "abort at cycle %0d: pass_ready %b acc_ready %b dump busy %b reader idle %b fft_valid %b",
        cycle, pass_ready, acc_ready, dut.dump_busy, dut.reader_idle, fft_valid);
    abort <= 1'b1;
    aborted = 1'b1;
    @(posedge clk_i);
    abort <= 1'b0;
    wait_cycles = 0;
    while (!idle) begin
      @(posedge clk_i);
      wait_cycles++;
      if (wait_cycles > 64) begin
        fail("idle_o not high 64 cycles after the abort");
      end
    end
    while (random_running) @(posedge clk_i);
    repeat (4) @(posedge clk_i);
    if (fft_valid || !idle) begin
      fail("output or activity after the abort");
    end
  endtask

  initial begin
    job        = '0;
    job_start  = 1'b0;
    abort      = 1'b0;
    pass_valid = 1'b0;
    pass_cmd   = '0;
    mix        = '0;
    replica    = '0;
    load_case();
    job.seg_count = SegCountW'(segments);
    job.seg_len   = SegLenW'(seg_len);
    job.fft_size  = fft_size_e'(fft_code);
    job.coh_shift = 4'(coh_shift);
    job.tag       = 16'($urandom);

    rd_cmd_valid  = 1'b0;
    rd_cmd        = '0;

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);
    if ($value$plusargs("abort_max=%d", abort_max)) begin
      if (!$value$plusargs("abort_min=%d", abort_min)) begin
        abort_min = 1;
      end
      run_aborted_job();
    end

    checking = 1'b1;
    job_start <= 1'b1;
    @(posedge clk_i);
    job_start <= 1'b0;
    fork
      issue_reads(passes, 1'b0);
    join_none

    for (int unsigned pass_index = 0; pass_index < passes; pass_index++) begin
      drive_pass(pass_index);
    end
    stream_done = 1'b1;
  end

  always @(posedge clk_i) begin
    if (dump_done && checking) begin
      dumps_seen <= dumps_seen + 1;
    end
  end

  // Back end: read commands, one a pass
  task automatic issue_reads(input int unsigned count, input bit until_abort);
    // One assignment a variable per time step, because Verilator loses the
    // later of two nonblocking assignments made after a resume
    for (int unsigned pass_index = 0; pass_index < count; pass_index++) begin
      int unsigned delay;
      delay = $urandom_range(0, 3);
      if (delay != 0) begin
        rd_cmd_valid <= 1'b0;
        repeat (delay) @(posedge clk_i);
      end
      rd_cmd_valid <= 1'b1;
      rd_cmd       <= slot_cmd_t'(pass_index == count - 1);
      @(posedge clk_i);
      while (!rd_cmd_ready && !(until_abort && aborted)) @(posedge clk_i);
      if (until_abort && aborted) begin
        break;
      end
    end
    rd_cmd_valid <= 1'b0;
  endtask

  // FFT side with random backpressure
  int unsigned points_expected;

  initial begin
    fft_ready = 1'b0;
    wait (rst_ni);
    forever begin
      @(posedge clk_i);
      fft_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && fft_valid && fft_ready && checking) begin
      int unsigned want_re;
      int unsigned want_im;
      int unsigned want_branch;
      int unsigned want_exp;
      int unsigned want_first;
      int unsigned want_last;
      int unsigned want_pass_last;
      int count;
      count = $fscanf(
          expect_file,
          "%h %h %h %h %h %h %h",
          want_re,
          want_im,
          want_branch,
          want_exp,
          want_first,
          want_last,
          want_pass_last
      );
      if (count != 7) begin
        fail($sformatf("FFT point %0d beyond expect.hex", points_seen));
      end
      if (8'(fft.re) != 8'(want_re) || 8'(fft.im) != 8'(want_im)
          || 32'(fft.branch) != want_branch || 32'(fft.exp) != want_exp
          || 32'(fft.first) != want_first || 32'(fft.last) != want_last
          || 32'(fft.pass_last) != want_pass_last) begin
        fail($sformatf(
             {
               "point %0d (pass %0d branch %0d index %0d): got re %02x im %02x branch %0d exp %0d ",
               "first %0d last %0d pass_last %0d, expected %02x %02x %0d %0d %0d %0d %0d"
             },
             points_seen,
             points_seen / (points * branches),
             (points_seen / points) % branches,
             points_seen % points,
             8'(fft.re),
             8'(fft.im),
             fft.branch,
             fft.exp,
             fft.first,
             fft.last,
             fft.pass_last,
             want_re,
             want_im,
             want_branch,
             want_exp,
             want_first,
             want_last,
             want_pass_last
             ));
      end
      // Every entry of the pass is written before the reader reads it, so the
      // flag already shows the clamps of this pass and the passes before
      if (pass_sat[points_seen/(points*branches)] && sat !== 1'b1) begin
        fail($sformatf("point %0d: saturation flag %b, the reference has a clamp", points_seen,
                       sat));
      end
      points_seen <= points_seen + 1;
    end
  end

  // Bank writes: every (branch, segment) entry exactly once per pass
  int unsigned write_count[2][NumBranches][64];
  int unsigned fill_pass;
  int unsigned dump_pauses;
  int unsigned both_live_cycles;
  int unsigned bubbles;

  always @(posedge clk_i) begin
    if (rst_ni && checking) begin
      if (dut.wr_en) begin
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          int unsigned address;
          int unsigned branch;
          int unsigned offset;
          int unsigned slot;
          int unsigned segment;
          address = 32'(dut.wr_addr[bank]);
          branch  = address >> 3;
          offset  = address & 7;
          slot    = two_slots ? offset >> 2 : 0;
          segment = (two_slots ? offset & 3 : offset) * 8 + ((bank - branch) & 7);
          if (slot != (two_slots ? fill_pass % 2 : 0)) begin
            fail($sformatf("pass %0d wrote slot %0d", fill_pass, slot));
          end
          if (segment >= segments || branch >= NumBranches) begin
            fail($sformatf("write outside the pass: bank %0d address %0d", bank, address));
          end
          write_count[slot][branch][segment]++;
          if (write_count[slot][branch][segment] != 1) begin
            fail($sformatf(
                 "entry (%0d, %0d) of slot %0d written twice in pass %0d",
                 branch,
                 segment,
                 slot,
                 fill_pass
                 ));
          end
        end
      end
      if (dump_done && dut.last_seg_q) begin
        int unsigned slot;
        slot = two_slots ? fill_pass % 2 : 0;
        for (int unsigned branch = 0; branch < NumBranches; branch++) begin
          for (int unsigned segment = 0; segment < segments; segment++) begin
            if (write_count[slot][branch][segment] != 1) begin
              fail($sformatf(
                   "entry (%0d, %0d) written %0d times in pass %0d",
                   branch,
                   segment,
                   write_count[slot][branch][segment],
                   fill_pass
                   ));
            end
            write_count[slot][branch][segment] = 0;
          end
        end
        fill_pass <= fill_pass + 1;
      end
      if (dut.u_dump.dump_q && dut.rd_en) begin
        dump_pauses <= dump_pauses + 1;
      end
      if (fft_ready && !fft_valid && points_seen % (points * NumBranches) != 0) begin
        bubbles <= bubbles + 1;
      end
      if (dut.occupancy == 2) begin
        both_live_cycles <= both_live_cycles + 1;
      end
    end
  end

  // End of test
  initial begin
    wait (rst_ni);
    wait (stream_done);
    points_expected = passes * NumBranches * points;
    while (points_seen < points_expected) @(posedge clk_i);
    repeat (64) @(posedge clk_i);
    if (!idle) begin
      fail("idle_o low 64 cycles after the last point");
    end
    if (fft_valid) begin
      fail("FFT valid after the last expected point");
    end
    if (sat !== pass_sat[passes-1]) begin
      fail($sformatf("saturation flag %b at the end, the reference gives %b", sat,
                     pass_sat[passes-1]));
    end
    if (dumps_seen != passes * segments) begin
      fail($sformatf("%0d dumps, expected %0d", dumps_seen, passes * segments));
    end
    if (fill_pass != passes) begin
      fail($sformatf("%0d slots filled, expected %0d", fill_pass, passes));
    end
    if (dump_pauses < min_pauses) begin
      fail($sformatf(
           "dump paused %0d times for the reader, at least %0d wanted", dump_pauses, min_pauses));
    end
    if (both_live_cycles < min_both_live) begin
      fail($sformatf(
           "both slots held for %0d cycles, at least %0d wanted", both_live_cycles, min_both_live));
    end
    if (bubbles > max_bubbles) begin
      fail($sformatf("%0d cycles without a point inside a slot while the FFT was ready", bubbles));
    end
    $display("points %0d, dumps %0d, dump pauses %0d, cycles with both slots held %0d, bubbles %0d",
             points_seen, dumps_seen, dump_pauses, both_live_cycles, bubbles);
    $display("saturation flag %0d, as the reference", sat);
    $display("TEST PASSED");
    $finish;
  end

endmodule
