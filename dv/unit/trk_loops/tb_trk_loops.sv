// Loops arithmetic testbench: replays the vectors of gen_loops_cases.py

module tb_trk_loops;
  import mrj_trk_pkg::*;

  localparam int unsigned MaxCycles = 5_000_000;
  // Every channel's update within the record-to-update bound
  localparam int unsigned UpdateCyclesBudget = UpdateCyclesMax / NumChannels;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // Core
  logic core_start = 1'b0;
  logic core_busy;
  logic core_done;
  trk_interval_t interval;
  trk_loop_chan_t state_in;
  trk_loop_cfg_t cfg;
  trk_profile_t [NumProfiles-1:0] profiles;
  trk_lock_cfg_t lock_cfg;
  trk_update_t update;
  trk_loop_status_t status;
  logic state_write;
  trk_loop_chan_t state_out;
  trk_loop_events_t events;

  // The loop state register that the core updates in place
  always @(posedge clk) begin
    if (state_write) state_in <= state_out;
  end

  assign events = '{phase_lock: status.ev_phase_lock, loss_of_lock: status.ev_loss_of_lock};

  mrj_trk_loops_core dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .start_i      (core_start),
      .interval_i   (interval),
      .state_i      (state_in),
      .cfg_i        (cfg),
      .profiles_i   (profiles),
      .lock_cfg_i   (lock_cfg),
      .busy_o       (core_busy),
      .done_o       (core_done),
      .update_o     (update),
      .status_o     (status),
      .state_write_o(state_write),
      .state_o      (state_out)
  );

  // CORDIC alone, for inputs beyond the interval width
  logic cordic_start = 1'b0;
  logic signed [CordicInW-1:0] cordic_x;
  logic signed [CordicInW-1:0] cordic_y;
  logic cordic_busy;
  logic cordic_done;
  logic signed [AngleW-1:0] theta2;
  logic signed [AngleW-1:0] theta4;
  logic [MagW-1:0] magnitude;
  logic signed [NormW-1:0] xn;
  logic signed [NormW-1:0] yn;

  mrj_trk_loops_cordic u_cordic (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .start_i    (cordic_start),
      .x_i        (cordic_x),
      .y_i        (cordic_y),
      .busy_o     (cordic_busy),
      .done_o     (cordic_done),
      .theta2_o   (theta2),
      .theta4_o   (theta4),
      .magnitude_o(magnitude),
      .xn_o       (xn),
      .yn_o       (yn)
  );

  // Divider alone, for operands beyond what the core forms
  logic div_start = 1'b0;
  logic div_negative;
  logic [DivW-1:0] div_numerator;
  logic [DivW-1:0] div_denominator;
  logic div_busy;
  logic div_done;
  logic signed [DiscW-1:0] quotient;

  mrj_trk_loops_div u_div (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .start_i      (div_start),
      .negative_i   (div_negative),
      .numerator_i  (div_numerator),
      .denominator_i(div_denominator),
      .busy_o       (div_busy),
      .done_o       (div_done),
      .quotient_o   (quotient)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned updates = 0;
  int unsigned cordic_runs = 0;
  int unsigned divisions = 0;
  int unsigned worst_cycles = 0;
  int unsigned locks = 0;
  int unsigned losses = 0;
  int unsigned steps = 0;
  int unsigned resets = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("TEST FAILED: watchdog");
      $finish;
    end
  end

  task automatic check(input bit good, input string what);
    if (!good) begin
      errors++;
      $error("mismatch at %0t: %s", $time, what);
      if (errors > 20) begin
        $display("TEST FAILED: too many mismatches");
        $finish;
      end
    end
  endtask

  // Reset in the middle of an update, then the same update again from idle
  task automatic abort_core();
    int unsigned wait_cycles;
    trk_loop_chan_t state_saved;
    wait_cycles = $urandom_range(150, 1);
    state_saved = state_in;
    @(negedge clk);
    core_start = 1'b1;
    @(negedge clk);
    core_start = 1'b0;
    repeat (wait_cycles) @(negedge clk);
    rst_ni = 1'b0;
    @(negedge clk);
    check(!core_busy && !core_done, "core busy or done in reset");
    rst_ni   = 1'b1;
    state_in = state_saved;
    check(!core_busy && !core_done, "core busy or done after reset");
    resets++;
  endtask

  task automatic run_core(input logic [$bits(trk_update_t)-1:0] update_expected,
                          input logic [$bits(trk_loop_chan_t)-1:0] state_expected,
                          input logic [1:0] events_expected, input int unsigned line);
    int unsigned start_cycle;
    if (updates % 37 == 5) abort_core();
    @(negedge clk);
    core_start  = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    core_start = 1'b0;
    while (!core_done) @(negedge clk);
    if (cycle - start_cycle > worst_cycles) worst_cycles = cycle - start_cycle;
    check(update === trk_update_t'(update_expected), $sformatf(
          "line %0d update %h, expected %h", line, update, update_expected));
    check(state_in === trk_loop_chan_t'(state_expected), $sformatf(
          "line %0d state %h, expected %h", line, state_in, state_expected));
    check(
        status.channel === update.channel && status.tag === update.tag
          && status.mode === state_in.mode && status.pl === state_in.pl
          && status.cn0_valid === state_in.cn0_valid && status.cn0 === state_in.cn0,
        $sformatf("line %0d status %h", line, status));
    check(events === trk_loop_events_t'(events_expected), $sformatf(
          "line %0d events %b, expected %b", line, events, events_expected));
    locks += events.phase_lock;
    losses += events.loss_of_lock;
    steps += update.step != STEP_NONE;
    updates++;
  endtask

  initial begin
    string path;
    string kind;
    int fd;
    int line;
    logic [$bits(trk_interval_t)-1:0] interval_word;
    logic [$bits(trk_loop_chan_t)-1:0] state_word;
    logic [$bits(trk_loop_cfg_t)-1:0] cfg_word;
    logic [$bits(profiles)-1:0] profiles_word;
    logic [$bits(trk_lock_cfg_t)-1:0] lock_word;
    logic [$bits(trk_update_t)-1:0] update_word;
    logic [$bits(trk_loop_chan_t)-1:0] new_state_word;
    logic [1:0] events_word;
    logic [AngleW-1:0] theta2_expected;
    logic [AngleW-1:0] theta4_expected;
    logic [MagW-1:0] magnitude_expected;
    logic [NormW-1:0] xn_expected;
    logic [NormW-1:0] yn_expected;
    logic [DiscW-1:0] quotient_expected;

    line = 0;
    if (!$value$plusargs("case=%s", path)) begin
      $display("TEST FAILED: no +case");
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1);
    end

    interval = '0;
    state_in = '0;
    cfg = '0;
    profiles = '0;
    lock_cfg = '0;
    cordic_x = '0;
    cordic_y = '0;
    div_negative = 1'b0;
    div_numerator = '0;
    div_denominator = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      line++;
      if (kind == "C") begin
        if ($fscanf(
                fd,
                "%h %h %h %h %h %h %h %h",
                interval_word,
                state_word,
                cfg_word,
                profiles_word,
                lock_word,
                update_word,
                new_state_word,
                events_word
            ) != 8) begin
          $display("TEST FAILED: line %0d does not parse", line);
          $fatal(1);
        end
        interval = trk_interval_t'(interval_word);
        state_in = trk_loop_chan_t'(state_word);
        cfg = trk_loop_cfg_t'(cfg_word);
        profiles = profiles_word;
        lock_cfg = trk_lock_cfg_t'(lock_word);
        run_core(update_word, new_state_word, events_word, line);
      end else if (kind == "R") begin
        if ($fscanf(
                fd,
                "%h %h %h %h %h %h %h",
                cordic_x,
                cordic_y,
                theta2_expected,
                theta4_expected,
                magnitude_expected,
                xn_expected,
                yn_expected
            ) != 7) begin
          $display("TEST FAILED: line %0d does not parse", line);
          $fatal(1);
        end
        @(negedge clk);
        cordic_start = 1'b1;
        @(negedge clk);
        cordic_start = 1'b0;
        while (!cordic_done) @(negedge clk);
        check(
            {theta2, theta4, magnitude, xn, yn} === {theta2_expected, theta4_expected,
              magnitude_expected, xn_expected, yn_expected},
            $sformatf(
            "line %0d CORDIC (%0d, %0d) gave %h %h %h %h %h",
            line,
            cordic_x,
            cordic_y,
            theta2,
            theta4,
            magnitude,
            xn,
            yn
            ));
        cordic_runs++;
      end else if (kind == "D") begin
        if ($fscanf(
                fd, "%h %h %h %h", div_negative, div_numerator, div_denominator, quotient_expected
            ) != 4) begin
          $display("TEST FAILED: line %0d does not parse", line);
          $fatal(1);
        end
        @(negedge clk);
        div_start = 1'b1;
        @(negedge clk);
        div_start = 1'b0;
        while (!div_done) @(negedge clk);
        check(quotient === quotient_expected, $sformatf(
              "line %0d divider %0d / %0d gave %0d, expected %0d",
              line,
              div_numerator,
              div_denominator,
              quotient,
              $signed(
                  quotient_expected
              )
              ));
        divisions++;
      end else begin
        $display("TEST FAILED: line %0d has kind '%s'", line, kind);
        $fatal(1);
      end
    end
    $fclose(fd);

    $display(
        "updates %0d (phase locks %0d, losses of lock %0d, steps %0d, resets %0d), CORDIC runs %0d, divisions %0d",
        updates, locks, losses, steps, resets, cordic_runs, divisions);
    $display("longest update: %0d cycles from start to done", worst_cycles);
    if (updates + cordic_runs + divisions == 0) begin
      $display("TEST FAILED: no vectors");
      $fatal(1);
    end
    if (worst_cycles > UpdateCyclesBudget) begin
      $display("TEST FAILED: an update took %0d cycles, above %0d", worst_cycles,
               UpdateCyclesBudget);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
