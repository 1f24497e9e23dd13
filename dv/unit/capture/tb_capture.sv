// Capture and replay testbench, checked against its own model of the buffer

module tb_capture;
  import mrj_pkg::*;

  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned AbortIdleCycles = 64;
  localparam int unsigned MaxGap = 6;
  localparam int unsigned MaxReadyWait = 30;
  localparam int unsigned MaxDumpWait = 40;

  typedef enum int {
    STROBE_OFF,
    STROBE_EVERY,
    STROBE_RANDOM,
    STROBE_4,
    STROBE_20,
    STROBE_40
  } strobe_mode_e;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  job_desc_t job = '0;
  logic job_start = 1'b0;
  logic abort_req = 1'b0;
  logic sample_valid = 1'b0;
  logic [SampleW-1:0] sample = '0;
  logic cap_start = 1'b0;
  logic [CapLenW-1:0] cap_len = '0;
  cap_status_t cap_status;
  logic pass_valid = 1'b0;
  logic pass_ready;
  pass_cmd_t pass = '0;
  logic line_ready = 1'b1;
  logic acc_ready = 1'b1;
  rep_t rep;
  logic dump_done = 1'b0;
  logic idle;

  always #5 clk = ~clk;

  mrj_capture dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .job_i         (job),
      .job_start_i   (job_start),
      .abort_i       (abort_req),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .cap_start_i   (cap_start),
      .cap_len_i     (cap_len),
      .cap_status_o  (cap_status),
      .pass_valid_i  (pass_valid),
      .pass_ready_o  (pass_ready),
      .pass_i        (pass),
      .line_ready_i  (line_ready),
      .acc_ready_i   (acc_ready),
      .rep_o         (rep),
      .dump_done_i   (dump_done),
      .idle_o        (idle)
  );

  int unsigned cycle_count = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle_count);
    $fatal(1);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MaxCycles) begin
      fail("watchdog");
    end
  end

  // Front end
  strobe_mode_e strobe_mode = STROBE_OFF;
  int unsigned  strobe_wait = 0;

  function automatic int unsigned next_gap(strobe_mode_e mode);
    case (mode)
      STROBE_EVERY:  return 0;
      STROBE_RANDOM: return $urandom_range(0, MaxGap - 1);
      STROBE_4:      return 3;
      STROBE_20:     return 19;
      default:       return 39;
    endcase
  endfunction

  always @(posedge clk) begin
    #1;
    sample = SampleW'($urandom);
    if (strobe_mode == STROBE_OFF) begin
      sample_valid = 1'b0;
    end else if (strobe_wait == 0) begin
      sample_valid = 1'b1;
      strobe_wait  = next_gap(strobe_mode);
    end else begin
      sample_valid = 1'b0;
      strobe_wait--;
    end
  end

  // Model state, updated at every clock edge from the inputs before it
  logic [SampleW-1:0] model_buffer[CapSamples];
  logic [31:0] model_count;
  logic [31:0] model_tag;
  logic model_busy;
  logic model_valid;
  logic model_filling;
  int unsigned model_len;
  int unsigned model_stored;
  int unsigned done_wait;

  logic pass_active;
  logic ready_seen;
  logic holding;
  logic in_segment;
  int unsigned pass_start;
  int unsigned pass_segs;
  int unsigned pass_seg_len;
  int unsigned pass_index;
  int unsigned abort_age;
  int unsigned passes_done;
  int unsigned samples_checked;

  // Events for the codegen and corr stand-ins
  logic fire_seen = 1'b0;
  logic seg_seen = 1'b0;
  logic abort_seen = 1'b0;

  task automatic reset_model();
    model_count = '0;
    model_tag = '0;
    model_busy = 1'b0;
    model_valid = 1'b0;
    model_filling = 1'b0;
    model_len = 0;
    model_stored = 0;
    done_wait = 0;
    pass_active = 1'b0;
    ready_seen = 1'b0;
    holding = 1'b0;
    in_segment = 1'b0;
    abort_age = AbortIdleCycles;
  endtask

  initial begin
    reset_model();
    passes_done = 0;
    samples_checked = 0;
  end

  // Capture status
  task automatic check_capture();
    if (cap_status.sample_count !== model_count) begin
      fail($sformatf("sample count %0d, expected %0d", cap_status.sample_count, model_count));
    end
    if (32'(cap_status.length) !== model_stored) begin
      fail($sformatf("capture count %0d, expected %0d", cap_status.length, model_stored));
    end
    if (cap_status.time_tag !== model_tag) begin
      fail($sformatf("time tag %0d, expected %0d", cap_status.time_tag, model_tag));
    end
    if (model_filling) begin
      if (cap_status.busy !== 1'b1 || cap_status.valid !== 1'b0) begin
        fail("capture not busy while samples are missing");
      end
    end else if (model_busy) begin
      // The last word may take a cycle or two to reach the buffer
      if (cap_status.valid === 1'b1) begin
        if (cap_status.busy !== 1'b0) begin
          fail("capture busy and valid together");
        end
        model_busy  = 1'b0;
        model_valid = 1'b1;
      end else begin
        done_wait++;
        if (cap_status.busy !== 1'b1 || done_wait > 2) begin
          fail("capture did not become valid after its last sample");
        end
      end
    end else if (cap_status.busy !== 1'b0 || cap_status.valid !== model_valid) begin
      fail($sformatf(
           "capture busy %b valid %b, expected 0 and %b",
           cap_status.busy,
           cap_status.valid,
           model_valid
           ));
    end
  endtask

  // Replay stream
  task automatic check_replay();
    int unsigned total;
    logic [SampleW-1:0] expected;
    total = pass_segs * pass_seg_len;
    if (rep.valid === 1'b1) begin
      if (!pass_active || holding || !ready_seen) begin
        fail($sformatf(
             "sample replayed outside a segment (active %b hold %b ready %b)",
             pass_active,
             holding,
             ready_seen
             ));
      end
      expected = model_buffer[pass_start+pass_index];
      if (rep.sample !== expected) begin
        fail($sformatf(
             "sample %0d of the window at %0d is %h, expected %h",
             pass_index,
             pass_start,
             rep.sample,
             expected
             ));
      end
      if (rep.seg_last !== (pass_index % pass_seg_len == pass_seg_len - 1)) begin
        fail($sformatf("seg_last %b at sample %0d, M %0d", rep.seg_last, pass_index, pass_seg_len));
      end
      if (rep.pass_last !== (pass_index == total - 1)) begin
        fail($sformatf("pass_last %b at sample %0d of %0d", rep.pass_last, pass_index, total));
      end
      pass_index++;
      samples_checked++;
      in_segment = !rep.seg_last;
      if (rep.seg_last) begin
        holding  = 1'b1;
        seg_seen = 1'b1;
      end
    end else if (rep.valid !== 1'b0) begin
      fail("replay valid unknown");
    end else begin
      if (in_segment) begin
        fail($sformatf("gap inside a segment after sample %0d", pass_index));
      end
      if (rep.seg_last !== 1'b0 || rep.pass_last !== 1'b0) begin
        fail("segment flags without a sample");
      end
    end

    if (pass_active && !ready_seen && line_ready && acc_ready) begin
      ready_seen = 1'b1;
    end

    if (pass_ready !== !pass_active) begin
      fail($sformatf(
           "pass_ready %b with a pass %s", pass_ready, pass_active ? "in progress" : "finished"));
    end
    if (pass_active && idle !== 1'b0) begin
      fail("idle during a pass");
    end
    if (!pass_active && !model_busy && abort_age >= AbortIdleCycles && idle !== 1'b1) begin
      fail("not idle with nothing in progress");
    end

    if (dump_done) begin
      holding = 1'b0;
      if (pass_active && pass_index == total) begin
        pass_active = 1'b0;
        passes_done++;
      end
    end
  endtask

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_model();
    end else begin
      check_capture();
      check_replay();
      if (abort_age < AbortIdleCycles) begin
        abort_age++;
      end

      if (abort_req) begin
        // Abort invalidates the buffer only while a capture runs
        if (model_busy) begin
          model_valid = 1'b0;
        end
        model_busy = 1'b0;
        model_filling = 1'b0;
        pass_active = 1'b0;
        holding = 1'b0;
        in_segment = 1'b0;
        abort_age = 0;
        abort_seen = 1'b1;
      end
      if (sample_valid && model_filling) begin
        if (model_stored == 0) begin
          model_tag = model_count;
        end
        model_buffer[model_stored] = sample;
        model_stored++;
        if (model_stored == model_len) begin
          model_filling = 1'b0;
          done_wait = 0;
        end
      end
      if (cap_start) begin
        model_busy = 1'b1;
        model_valid = 1'b0;
        model_filling = 1'b1;
        model_len = 32'(cap_len);
        model_stored = 0;
      end
      if (sample_valid) begin
        model_count++;
      end
      if (pass_valid) begin
        pass_active = 1'b1;
        ready_seen = 1'b0;
        pass_start = 32'(pass.window_start);
        pass_segs = 32'(job.seg_count);
        pass_seg_len = 32'(job.seg_len);
        pass_index = 0;
        fire_seen = 1'b1;
      end
    end
  end

  // Codegen and corr stand-ins: ready levels and dump pulses
  int unsigned line_wait = 0;
  int unsigned acc_wait = 0;
  int unsigned dump_wait = 0;

  function automatic int unsigned ready_delay();
    return ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, MaxReadyWait);
  endfunction

  always @(posedge clk) begin
    #1;
    dump_done = 1'b0;
    if (!rst_ni || abort_seen) begin
      line_wait  = 0;
      acc_wait   = 0;
      dump_wait  = 0;
      seg_seen   = 1'b0;
      fire_seen  = 1'b0;
      abort_seen = 1'b0;
    end
    if (fire_seen) begin
      line_wait = ready_delay();
      acc_wait  = ready_delay();
      fire_seen = 1'b0;
    end
    if (seg_seen) begin
      dump_wait = $urandom_range(1, MaxDumpWait);
      seg_seen  = 1'b0;
    end
    line_ready = (line_wait == 0);
    acc_ready  = (acc_wait == 0);
    if (line_wait > 0) line_wait--;
    if (acc_wait > 0) acc_wait--;
    if (dump_wait > 0) begin
      dump_wait--;
      dump_done = (dump_wait == 0);
    end
  end

  // Sequencer
  // The sequencer drives at 2 time units after the edge, after the front end
  // and the stand-ins have driven theirs.
  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic wait_free();
    while (cap_status.busy || !pass_ready) begin
      step();
    end
  endtask

  task automatic start_capture(input int unsigned length);
    wait_free();
    cap_start = 1'b1;
    cap_len   = CapLenW'(length);
    step();
    cap_start = 1'b0;
    cap_len   = CapLenW'($urandom);
  endtask

  task automatic pulse_abort();
    abort_req = 1'b1;
    step();
    abort_req = 1'b0;
  endtask

  task automatic finish_capture();
    while (!cap_status.valid) begin
      step();
    end
  endtask

  task automatic start_job(input int unsigned segs, input int unsigned seg_len);
    wait_free();
    job = job_desc_t'({($bits(job_desc_t) + 31) / 32{$urandom}});
    job.seg_count = SegCountW'(segs);
    job.seg_len = SegLenW'(seg_len);
    job_start = 1'b1;
    step();
    job_start = 1'b0;
  endtask

  // Issues one pass and waits for its end, or aborts it after abort_after
  // cycles when abort_after is not negative
  task automatic run_pass(input int unsigned start, input int abort_after = -1);
    int unsigned waited;
    wait_free();
    pass = pass_cmd_t'({($bits(pass_cmd_t) + 31) / 32{$urandom}});
    pass.window_start = 16'(start);
    pass_valid = 1'b1;
    step();
    pass_valid = 1'b0;
    waited = 0;
    while (pass_active) begin
      if (abort_after >= 0 && waited == abort_after) begin
        pulse_abort();
        break;
      end
      step();
      waited++;
    end
    step();
  endtask

  // Random job shape within the stored samples
  int unsigned job_segs;
  int unsigned job_seg_len;

  function automatic int unsigned min(input int unsigned a, input int unsigned b);
    return a < b ? a : b;
  endfunction

  task automatic pick_shape(input int unsigned stored, input bit long_segments);
    int unsigned limit;
    job_segs = $urandom_range(1, min(MaxSegs, stored / MinSegLen));
    limit = min(MaxSegLen, stored / job_segs);
    if (!long_segments) begin
      limit = min(limit, 100);
    end
    job_seg_len = $urandom_range(MinSegLen, limit);
  endtask

  function automatic int unsigned pick_start(input int unsigned stored);
    int unsigned span;
    span = job_segs * job_seg_len;
    return ($urandom_range(0, 2) == 0) ? stored - span : $urandom_range(0, stored - span);
  endfunction

  task automatic replay_some(input int unsigned passes, input bit long_segments = 1'b0);
    if (model_stored < MinSegLen) begin
      return;
    end
    pick_shape(model_stored, long_segments);
    start_job(job_segs, job_seg_len);
    repeat (passes) begin
      run_pass(pick_start(model_stored));
    end
  endtask

  function automatic int unsigned random_length();
    int unsigned kind;
    kind = $urandom_range(0, 9);
    if (kind < 3) return $urandom_range(1, 100);
    if (kind < 7) return $urandom_range(100, min(2000, CapSamples));
    if (kind < 9) return $urandom_range(1, CapSamples / 4);
    return CapSamples;
  endfunction

  initial begin
    int unsigned checked_before;

    // A strobe in the first cycle after reset is counted
    strobe_mode = STROBE_EVERY;
    step(3);
    if (cap_status.sample_count !== '0 || cap_status.busy !== 1'b0 ||
        cap_status.valid !== 1'b0 || rep.valid !== 1'b0) begin
      fail("status not cleared in reset");
    end
    rst_ni = 1'b1;
    if (sample_valid !== 1'b1) begin
      fail("no strobe in the first cycle after reset");
    end
    step();
    if (cap_status.sample_count !== 32'd1) begin
      fail($sformatf("first strobe after reset gave count %0d", cap_status.sample_count));
    end
    step(20);

    // Partial words, every start nibble and segment flags
    strobe_mode = STROBE_RANDOM;
    for (int unsigned length = 1; length <= 9; length++) begin
      start_capture(length);
      finish_capture();
    end
    start_capture(8 * 40 + 5);
    finish_capture();
    start_job(2, 33);
    for (int unsigned nibble = 0; nibble < 8; nibble++) begin
      run_pass(nibble);
      run_pass(model_stored - 66 - nibble);
    end
    run_pass(model_stored - 66);
    start_job(1, 32);
    run_pass(model_stored - 32);
    start_job(min(MaxSegs, 10), 32);
    run_pass(model_stored - 32 * min(MaxSegs, 10));

    // Every strobe spacing of the front end
    for (int mode = STROBE_EVERY; mode <= STROBE_40; mode++) begin
      strobe_mode = strobe_mode_e'(mode);
      start_capture($urandom_range(64, 300));
      finish_capture();
      replay_some(2);
    end

    // A capture over a valid buffer, aborted halfway
    strobe_mode = STROBE_EVERY;
    start_capture(500);
    step(200);
    if (cap_status.valid !== 1'b0 || cap_status.busy !== 1'b1) begin
      fail("capture over a valid buffer did not invalidate it");
    end
    pulse_abort();
    step(5);
    start_job(1, 32);
    strobe_mode = STROBE_RANDOM;
    start_capture(400);
    finish_capture();

    // Aborts in every replay phase
    start_job(3, 40);
    for (int unsigned k = 0; k < 12; k++) begin
      run_pass($urandom_range(0, model_stored - 120), $urandom_range(0, 200));
      step($urandom_range(0, 3));
    end
    run_pass(0);

    // Reset in the middle of a capture, then of a replay
    start_capture(300);
    step(100);
    #2;
    rst_ni = 1'b0;
    step(2);
    rst_ni = 1'b1;
    step(3);
    if (cap_status.valid !== 1'b0 || cap_status.busy !== 1'b0 || cap_status.length !== '0) begin
      fail("reset did not end the capture");
    end
    start_capture(700);
    finish_capture();
    start_job(4, 50);
    pass = '0;
    pass.window_start = 16'd3;
    pass_valid = 1'b1;
    step();
    pass_valid = 1'b0;
    step(60);
    #2;
    rst_ni = 1'b0;
    step();
    rst_ni = 1'b1;
    step(2);
    if (rep.valid !== 1'b0 || pass_ready !== 1'b1 || idle !== 1'b1) begin
      fail("reset did not end the replay");
    end
    start_capture(700);
    finish_capture();
    replay_some(3);

    // Random captures and windows
    for (int unsigned round = 0; round < 40; round++) begin
      strobe_mode = strobe_mode_e'($urandom_range(STROBE_EVERY, STROBE_4));
      start_capture(random_length());
      if ($urandom_range(0, 5) == 0) begin
        step($urandom_range(0, 300));
        if (cap_status.busy) begin
          pulse_abort();
          continue;
        end
      end
      finish_capture();
      replay_some($urandom_range(1, 3), $urandom_range(0, 3) == 0);
    end

    // The whole buffer, replayed to its last sample
    strobe_mode = STROBE_EVERY;
    start_capture(CapSamples);
    finish_capture();
    start_job(MaxSegs, min(MaxSegLen, CapSamples / MaxSegs));
    run_pass(CapSamples - MaxSegs * min(MaxSegLen, CapSamples / MaxSegs));

    checked_before = samples_checked;
    step(10);
    if (samples_checked != checked_before) begin
      fail("samples after the last pass");
    end
    $display("%0d passes, %0d samples checked, %0d strobes", passes_done, samples_checked,
             model_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
