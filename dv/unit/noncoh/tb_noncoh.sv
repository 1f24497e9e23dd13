// Unit testbench of mrj_noncoh, driven from a case file of gen_cases.py


module tb_noncoh;
  import mrj_pkg::*;

  localparam int unsigned AbortIdleLimit = 64;
  localparam int unsigned ResultIdleLimit = 64;

  logic       clk;
  logic       rst_n;
  job_desc_t  job;
  logic       job_start;
  logic       abort;
  logic       blk_valid;
  logic       blk_ready;
  blk_cmd_t   blk;
  logic       in_valid;
  logic       in_ready;
  fft_out_t   in_data;
  logic       res_valid;
  logic       res_ready;
  nc_result_t res;
  logic       coh_sat;
  logic       fft_sat;
  logic       idle;

  mrj_noncoh dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_i      (job),
      .job_start_i(job_start),
      .abort_i    (abort),
      .blk_valid_i(blk_valid),
      .blk_ready_o(blk_ready),
      .blk_i      (blk),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o      (res),
      .coh_sat_i  (coh_sat),
      .fft_sat_i  (fft_sat),
      .idle_o     (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Case file contents of the running job
  blk_cmd_t   cmd_queue      [$];
  fft_out_t   cell_queue     [$];
  nc_result_t expected;
  int         abort_after;
  int         coh_sat_at;
  int         fft_sat_at;
  int         in_rate;
  int         blk_rate;
  int         res_rate;
  int         cells_taken;
  logic       drive_enable;
  int         results_seen;
  longint     cycle;
  longint     watchdog_limit;
  int         min_forwards;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // Events the directed modes must reach
  int forwards;
  int held_cells;
  int window_scans;

  always @(posedge clk) begin
    if (rst_n && dut.power_valid && dut.forward && !dut.power_tag.first_pass) begin
      forwards <= forwards + 1;
    end
    if (rst_n && in_valid && dut.odd_next_q && dut.odd_history_q[2]) begin
      held_cells <= held_cells + 1;
    end
    if (rst_n && dut.state_q == dut.StScan && dut.state_d == dut.StScanWait) begin
      window_scans <= window_scans + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("blk valid %0d ready %0d, in valid %0d ready %0d, %0d commands and %0d cells left",
               blk_valid, blk_ready, in_valid, in_ready, cmd_queue.size(), cell_queue.size());
      fail($sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // Block commands, FFT outputs and result ready with random gaps
  always @(posedge clk) begin
    if (blk_valid && blk_ready && cmd_queue.size() > 0) begin
      void'(cmd_queue.pop_front());
    end
    if (in_valid && in_ready && cell_queue.size() > 0) begin
      void'(cell_queue.pop_front());
    end
    if (!drive_enable) begin
      cells_taken <= 0;
    end else if (in_valid && in_ready) begin
      cells_taken <= cells_taken + 1;
    end
    // An abort drops both streams, as the senders do
    if (!rst_n || !drive_enable) begin
      blk_valid <= 1'b0;
      in_valid  <= 1'b0;
    end
    if (drive_enable && (!blk_valid || blk_ready)) begin
      blk_valid <= cmd_queue.size() > 0 && $urandom_range(99) < blk_rate;
      blk       <= cmd_queue.size() > 0 ? cmd_queue[0] : '0;
    end
    if (drive_enable && (!in_valid || in_ready)) begin
      in_valid <= cell_queue.size() > 0 && $urandom_range(99) < in_rate;
      in_data  <= cell_queue.size() > 0 ? cell_queue[0] : '0;
    end
    res_ready <= $urandom_range(99) < res_rate;
  end

  // Clamp flags of corr and the FFT: sticky, raised once the job has taken the
  // case's number of cells, and cleared at a job start
  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      coh_sat <= 1'b0;
      fft_sat <= 1'b0;
    end else if (drive_enable) begin
      if (coh_sat_at != 0 && cells_taken >= coh_sat_at) begin
        coh_sat <= 1'b1;
      end
      if (fft_sat_at != 0 && cells_taken >= fft_sat_at) begin
        fft_sat <= 1'b1;
      end
    end
  end

  function automatic string peak_text(input peak_t peak);
    int bin;
    bin = int'(peak.bin);
    return $sformatf(
        "valid %0d value %0d point %0d bin %0d phase %0d",
        peak.valid,
        peak.value,
        peak.point,
        bin,
        peak.phase
    );
  endfunction

  task automatic check_result(input int job_index);
    if (res !== expected) begin
      for (int i = 0; i < NumPeaks; i++) begin
        $display("peak %0d got %s", i, peak_text(res.peaks[i]));
        $display("peak %0d exp %s", i, peak_text(expected.peaks[i]));
      end
      $display("noise got %0d exp %0d (sums %0d/%0d, window %0d/%0d)", res.noise, expected.noise,
               dut.total_sum_q, dut.total_count_q, dut.window_sum_q, dut.window_count_q);
      $display("detected got %0d exp %0d, saturated got %0d exp %0d", res.detected,
               expected.detected, res.saturated, expected.saturated);
      fail($sformatf("job %0d result differs from the reference", job_index));
    end
  endtask

  task automatic wait_idle(input int limit, input string what);
    int waited;
    waited = 0;
    while (!idle) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("idle_o low %0d cycles after %s", waited, what));
      end
    end
  endtask

  task automatic run_job(input int job_index);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start    <= 1'b0;
    drive_enable <= 1'b1;

    if (abort_after > 0) begin
      while (cells_taken < abort_after) begin
        @(posedge clk);
        if (res_valid) begin
          fail($sformatf("job %0d gave a result before its abort", job_index));
        end
      end
      abort        <= 1'b1;
      drive_enable <= 1'b0;
      cmd_queue.delete();
      cell_queue.delete();
      @(posedge clk);
      abort <= 1'b0;
      wait_idle(AbortIdleLimit, "abort");
      repeat (20) begin
        @(posedge clk);
        if (res_valid) begin
          fail($sformatf("job %0d gave a result after its abort", job_index));
        end
      end
      $display("job %0d aborted after %0d cells", job_index, abort_after);
      return;
    end

    while (!(res_valid && res_ready)) begin
      @(posedge clk);
    end
    check_result(job_index);
    drive_enable <= 1'b0;
    if (cmd_queue.size() != 0 || cell_queue.size() != 0) begin
      fail($sformatf(
           "job %0d ended with %0d commands and %0d cells left",
           job_index,
           cmd_queue.size(),
           cell_queue.size()
           ));
    end
    @(posedge clk);
    wait_idle(ResultIdleLimit, "the result");
    results_seen++;
    $display("job %0d matched: first peak %0d, noise %0d, detected %0d", job_index,
             expected.peaks[0].value, expected.noise, expected.detected);
  endtask

  initial begin
    string       path;
    string       header;
    string       tag;
    int          fd;
    int          count;
    int          job_index;
    int          branches;
    int unsigned fields    [23];
    int unsigned item      [14];

    job            = '0;
    job_start      = 1'b0;
    abort          = 1'b0;
    res_ready      = 1'b0;
    cycle          = 0;
    cells_taken    = 0;
    drive_enable   = 1'b0;
    results_seen   = 0;
    in_rate        = 100;
    blk_rate       = 100;
    res_rate       = 100;
    watchdog_limit = 2000000;
    forwards       = 0;
    held_cells     = 0;
    window_scans   = 0;
    min_forwards   = 0;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("min_forwards=%d", min_forwards));
    if (!$value$plusargs("case=%s", path)) begin
      fail("no +case= file given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end
    void'($fgets(header, fd));
    $write("case file %s: %s", path, header);
    count = $fscanf(fd, " %s %h", tag, branches);
    if (count != 2 || tag != "N" || branches != NumBranches) begin
      fail($sformatf("case file is for %0d branches, the build has %0d", branches, NumBranches));
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    job_index = 0;
    forever begin
      count = $fscanf(fd, " %s", tag);
      if (count != 1) begin
        fail("case file ends without its end record");
      end
      if (tag == "Z") begin
        break;
      end
      case (tag)
        "J": begin
          for (int i = 0; i < 14; i++) begin
            if ($fscanf(fd, " %h", item[i]) != 1) fail("short job record");
          end
          job                = '0;
          job.fft_size       = fft_size_e'(item[0]);
          job.freq_step_bins = PointW'(item[1]);
          job.nc_shift       = 5'(item[2]);
          job.excl_phase     = 8'(item[3]);
          job.excl_bin       = 6'(item[4]);
          job.code_len       = ChipW'(item[5]);
          job.thresh_pn      = ThreshW'(item[6]);
          job.thresh_12      = ThreshW'(item[7]);
          abort_after        = int'(item[8]);
          in_rate            = int'(item[9]);
          blk_rate           = int'(item[10]);
          res_rate           = int'(item[11]);
          coh_sat_at         = int'(item[12]);
          fft_sat_at         = int'(item[13]);
          cmd_queue.delete();
          cell_queue.delete();
        end
        "B": begin
          blk_cmd_t cmd;
          for (int i = 0; i < 8; i++) begin
            if ($fscanf(fd, " %h", item[i]) != 1) fail("short block record");
          end
          cmd.first_pass     = item[0][0];
          cmd.last_pass      = item[1][0];
          cmd.last_block     = item[2][0];
          cmd.guard_low      = item[3][0];
          cmd.guard_high     = item[4][0];
          cmd.point          = PointW'(item[5]);
          cmd.group_phase    = PhaseW'(item[6]);
          cmd.valid_branches = BranchCountW'(item[7]);
          cmd_queue.push_back(cmd);
        end
        "C": begin
          fft_out_t output_point;
          for (int i = 0; i < 7; i++) begin
            if ($fscanf(fd, " %h", item[i]) != 1) fail("short cell record");
          end
          output_point.branch    = BranchW'(item[0]);
          output_point.pos       = FftPosW'(item[1]);
          output_point.re        = FftW'(item[2]);
          output_point.im        = FftW'(item[3]);
          output_point.exp       = FftExpW'(item[4]);
          output_point.last      = item[5][0];
          output_point.pass_last = item[6][0];
          cell_queue.push_back(output_point);
        end
        "E", "A": begin
          if (tag == "E") begin
            for (int i = 0; i < 23; i++) begin
              if ($fscanf(fd, " %h", fields[i]) != 1) fail("short result record");
            end
            for (int i = 0; i < NumPeaks; i++) begin
              expected.peaks[i].valid = fields[5*i][0];
              expected.peaks[i].value = CellW'(fields[5*i+1]);
              expected.peaks[i].point = PointW'(fields[5*i+2]);
              expected.peaks[i].bin   = BinW'(fields[5*i+3]);
              expected.peaks[i].phase = PhaseW'(fields[5*i+4]);
            end
            expected.noise     = fields[20];
            expected.detected  = fields[21][0];
            expected.saturated = fields[22][0];
          end
          run_job(job_index);
          job_index++;
        end
        default: fail($sformatf("unknown record %s in the case file", tag));
      endcase
    end
    $fclose(fd);
    if (job_index == 0) begin
      fail("case file holds no job");
    end
    $display("%0d jobs run, %0d results checked", job_index, results_seen);
    $display("%0d forwarded words, %0d held odd cells, %0d window scans", forwards, held_cells,
             window_scans);
    if (forwards < min_forwards) begin
      fail($sformatf("only %0d forwarded words, %0d wanted", forwards, min_forwards));
    end
    if (window_scans == 0) begin
      fail("no window was scanned");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
