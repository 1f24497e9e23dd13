// Wipe-off testbench, replays the vectors of wipeoff_ref.py cycle by cycle

module tb_wipeoff;
  import mrj_pkg::*;

  localparam int unsigned MaxVectors = 200_000;
  localparam int unsigned MaxCycles = MaxVectors + 100;

  typedef struct packed {
    logic                       present;
    logic                       job_start;
    logic                       abort_req;
    logic                       pass_valid;
    logic                       first_window;
    logic [31:0]                carr_word;
    logic [31:0]                code_word;
    logic                       rep_valid;
    logic [SampleW-1:0] sample;
    logic                       seg_last;
    logic                       pass_last;
    logic                       exp_valid;
    logic signed [MixW-1:0]     exp_i;
    logic signed [MixW-1:0]     exp_q;
    logic                       exp_seg_last;
    logic                       exp_pass_last;
    logic [StepW-1:0]           exp_step;
    logic [4:0]                 pad;
  } vector_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  job_desc_t job;
  logic job_start;
  logic abort_cmd;
  logic pass_ready;
  logic pass_valid;
  pass_cmd_t pass;
  rep_t rep;
  mix_t mix;
  logic [StepW-1:0] step;
  logic idle;

  vector_t vectors[MaxVectors];
  int unsigned cycle_count = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  mrj_wipeoff dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .job_i       (job),
      .job_start_i (job_start),
      .abort_i     (abort_cmd),
      .pass_ready_o(pass_ready),
      .pass_valid_i(pass_valid),
      .pass_i      (pass),
      .rep_i       (rep),
      .mix_o       (mix),
      .step_o      (step),
      .idle_o      (idle)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle_count);
      $fatal(1);
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  task automatic apply(input vector_t vector);
    job_start = vector.job_start;
    abort_cmd = vector.abort_req;
    pass_valid = vector.pass_valid;
    pass = '0;
    pass.first_window = vector.first_window;
    pass.carr_word = vector.carr_word;
    pass.code_word = vector.code_word;
    pass.window_start = 16'($urandom);
    pass.group_phase = PhaseW'($urandom);
    rep = '{
        valid: vector.rep_valid,
        sample : vector.sample,
        seg_last: vector.seg_last,
        pass_last: vector.pass_last
    };
  endtask

  task automatic check(input int unsigned index, input vector_t vector);
    mix_t expected;
    expected = '{
        valid: vector.exp_valid,
        i: vector.exp_i,
        q: vector.exp_q,
        seg_last: vector.exp_seg_last,
        pass_last: vector.exp_pass_last
    };
    if (mix !== expected || step !== vector.exp_step) begin
      errors++;
      $display("vector %0d: mix %p step %0d, expected %p step %0d", index, mix, step, expected,
               vector.exp_step);
    end
    if (pass_ready !== 1'b1) begin
      errors++;
      $display("vector %0d: pass_ready low outside reset", index);
    end
    if (idle !== !vector.exp_valid) begin
      errors++;
      $display("vector %0d: idle %b with mix valid %b", index, idle, vector.exp_valid);
    end
  endtask

  initial begin
    string path;
    int unsigned count;

    job = job_desc_t'({$bits(job_desc_t) / 32 + 1{$urandom}});
    apply('0);
    if ($bits(vector_t) != 96) begin
      fail("vector_t does not match the 96-bit lines of wipeoff_ref.py");
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no +vectors= file given");
    end
    $readmemh(path, vectors);
    count = 0;
    while (count < MaxVectors && vectors[count].present === 1'b1) begin
      count++;
    end
    if (count < 100) begin
      fail($sformatf("only %0d vectors read from %s", count, path));
    end

    repeat (3) @(posedge clk);
    #1;
    if (mix !== '0 || step !== '0 || pass_ready !== 1'b0) begin
      fail("outputs not cleared in reset");
    end
    rst_ni = 1'b1;

    for (int unsigned k = 0; k < count; k++) begin
      apply(vectors[k]);
      @(posedge clk);
      #1;
      check(k, vectors[k]);
      if (errors > 10) begin
        fail("too many mismatches");
      end
    end

    if (errors != 0) begin
      fail($sformatf("%0d mismatches", errors));
    end
    $display("%0d vectors checked", count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
