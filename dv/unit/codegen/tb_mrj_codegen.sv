// Unit testbench of mrj_codegen, driven by a command stream from codegen_cases.py

module tb_mrj_codegen;
  import mrj_pkg::*;

  localparam int unsigned MaxWords = 1 << 16;
  localparam int unsigned MaxChips = 16384;
  localparam int unsigned OpJob = 1;
  localparam int unsigned OpChips = 2;
  localparam int unsigned OpPass = 3;
  localparam int unsigned OpMemWrite = 4;
  localparam int unsigned OpMemRead = 5;
  localparam int unsigned OpTable = 6;
  localparam int unsigned OpAbort = 7;
  localparam int unsigned OpEnd = 15;
  localparam int unsigned BuildNo = 0;
  localparam int unsigned BuildYes = 1;
  localparam int unsigned AbortIdleCycles = 64;

  logic                        clk;
  logic                        rst_n;
  job_desc_t                   job;
  logic                        job_start;
  logic                        abort;
  logic                        pass_ready;
  logic                        pass_valid;
  pass_cmd_t                   pass;
  logic                        line_ready;
  logic      [      StepW-1:0] step;
  logic      [NumBranches-1:0] replica;
  logic                        mem_req_valid;
  logic                        mem_req_ready;
  mem_req_t                    mem_req;
  logic                        mem_rsp_valid;
  logic      [           31:0] mem_rsp_rdata;
  logic      [      ChipW-1:0] table_prime;
  logic                        table_valid;
  logic                        table_building;
  logic                        idle;

  mrj_codegen dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .abort_i         (abort),
      .pass_ready_o    (pass_ready),
      .pass_valid_i    (pass_valid),
      .pass_i          (pass),
      .line_ready_o    (line_ready),
      .step_i          (step),
      .replica_o       (replica),
      .mem_req_valid_i (mem_req_valid),
      .mem_req_ready_o (mem_req_ready),
      .mem_req_i       (mem_req),
      .mem_rsp_valid_o (mem_rsp_valid),
      .mem_rsp_rdata_o (mem_rsp_rdata),
      .table_prime_o   (table_prime),
      .table_valid_o   (table_valid),
      .table_building_o(table_building),
      .idle_o          (idle)
  );

  logic [31:0] commands[MaxWords];
  logic chips[MaxChips];
  int unsigned code_len;
  int unsigned cursor;
  longint unsigned cycle;
  longint unsigned cycle_limit;
  longint unsigned line_base;
  longint unsigned line_quarters;
  int unsigned line_subcarrier;
  bit job_pending;
  bit build_seen;
  int unsigned build_expected;
  int unsigned checked_cycles;
  int unsigned checked_passes;
  int unsigned checked_words;
  int unsigned step_min;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      fail("watchdog expired");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  function automatic int unsigned next_word();
    int unsigned word;
    word   = commands[cursor];
    cursor = cursor + 1;
    return word;
  endfunction

  // Expected quarter of the replica, 1 for -1
  function automatic bit quarter(longint unsigned index);
    longint unsigned chip_index;
    int unsigned phase;
    bit pattern;
    chip_index = (index / 4) % longint'(code_len);
    phase      = int'(index % 4);
    unique case (line_subcarrier)
      1:       pattern = phase >= 2;
      2:       pattern = (phase == 1) || (phase == 2);
      default: pattern = 1'b0;
    endcase
    return chips[14'(chip_index)] ^ pattern;
  endfunction

  typedef enum int unsigned {
    WAIT_PASS_READY,
    WAIT_LINE_READY,
    WAIT_MEM_READY,
    WAIT_MEM_RSP
  } wait_e;

  function automatic logic signal_high(wait_e which);
    unique case (which)
      WAIT_PASS_READY: return pass_ready;
      WAIT_LINE_READY: return line_ready;
      WAIT_MEM_READY:  return mem_req_ready;
      default:         return mem_rsp_valid;
    endcase
  endfunction

  task automatic wait_for(input wait_e which, input int unsigned limit, input string what);
    int unsigned waited;
    logic seen;
    waited = 0;
    seen   = signal_high(which);
    while (seen !== 1'b1) begin
      @(negedge clk);
      waited++;
      seen = signal_high(which);
      if (waited > limit) begin
        fail($sformatf("%s not seen within %0d cycles", what, limit));
      end
    end
  endtask

  task automatic wait_job_ready();
    int unsigned waited;
    if (!job_pending) begin
      return;
    end
    waited = 0;
    while (pass_ready !== 1'b1) begin
      if (table_building === 1'b1) begin
        build_seen = 1'b1;
      end
      @(negedge clk);
      waited++;
      if (waited > 40000) begin
        fail("job setup did not finish");
      end
    end
    if (build_expected == BuildYes && !build_seen) begin
      fail($sformatf("no residue build for prime %0d", job.weil_prime));
    end
    if (build_expected == BuildNo && build_seen) begin
      fail($sformatf("unexpected residue build for prime %0d", job.weil_prime));
    end
    job_pending = 1'b0;
  endtask

  task automatic do_job();
    job                  = '0;
    job.code_src         = code_src_e'(next_word());
    job.weil_mode        = weil_mode_e'(next_word());
    job.code_len         = ChipW'(next_word());
    job.lfsr_a.taps      = ChipW'(next_word());
    job.lfsr_a.init      = ChipW'(next_word());
    job.lfsr_a.out_mask  = ChipW'(next_word());
    job.lfsr_a.short_len = ChipW'(next_word());
    job.lfsr_b.taps      = ChipW'(next_word());
    job.lfsr_b.init      = ChipW'(next_word());
    job.lfsr_b.out_mask  = ChipW'(next_word());
    job.lfsr_b.short_len = ChipW'(next_word());
    job.weil_prime       = ChipW'(next_word());
    job.weil_index       = ChipW'(next_word());
    job.weil_pos         = ChipW'(next_word());
    build_expected       = next_word();
    job.tag              = 16'h5A5A;
    job_start            = 1'b1;
    @(negedge clk);
    job_start   = 1'b0;
    job_pending = 1'b1;
    build_seen  = 1'b0;
    code_len    = 32'(job.code_len);
  endtask

  task automatic do_chips();
    int unsigned count;
    int unsigned word;
    count = next_word();
    if (count == 0 || count > MaxChips) begin
      fail("bad chip count in the case file");
    end
    for (int unsigned n = 0; n < count; n++) begin
      if (n % 32 == 0) begin
        word = next_word();
      end
      chips[n] = word[n%32];
    end
  endtask

  task automatic check_replica();
    for (int unsigned k = 0; k < NumBranches; k++) begin
      if (replica[k] !== quarter(line_base + 2 * k + line_quarters)) begin
        fail($sformatf(
             "replica bit %0d is %b at quarter %0d of the half (base %0d), expected %b",
             k,
             replica[k],
             line_quarters,
             line_base,
             quarter(
                 line_base + 2 * k + line_quarters
             )
             ));
      end
    end
  endtask

  task automatic do_pass();
    bit seek;
    bit first;
    int unsigned phase;
    int unsigned subcarrier;
    int unsigned cycles;
    seek       = next_word() != 0;
    first      = next_word() != 0;
    phase      = next_word();
    subcarrier = next_word();
    cycles     = next_word();
    wait_job_ready();
    wait_for(WAIT_PASS_READY, 10, "pass_ready");
    pass              = '0;
    pass.seek         = seek;
    pass.first_window = first;
    pass.group_phase  = PhaseW'(phase);
    pass.subcarrier   = subcarrier_e'(subcarrier);
    pass.code_word    = 32'h4000_0000;
    pass_valid        = 1'b1;
    @(negedge clk);
    pass_valid = 1'b0;
    if (first && line_ready !== 1'b0) begin
      fail("line_ready still high after a first-window command");
    end
    line_subcarrier = subcarrier;
    if (first) begin
      line_base     = 2 * longint'(phase);
      line_quarters = 0;
    end
    if (cycles == 0) begin
      return;
    end
    wait_for(WAIT_LINE_READY, 4 * code_len + 8 * NumBranches + 100, "line_ready");
    for (int unsigned c = 0; c < cycles; c++) begin
      check_replica();
      if (line_ready !== 1'b1 || pass_ready !== 1'b1) begin
        fail("line_ready or pass_ready dropped during the replay");
      end
      step = StepW'($urandom_range(step_min, 3));
      @(negedge clk);
      line_quarters += longint'(step);
    end
    step = '0;
    check_replica();
    checked_cycles += cycles;
    checked_passes++;
  endtask

  task automatic mem_access(input bit write, input mem_sel_e sel, input int unsigned word,
                            input logic [31:0] data, output logic [31:0] rdata);
    wait_for(WAIT_MEM_READY, 100, "mem_req_ready");
    mem_req.sel   = sel;
    mem_req.write = write;
    mem_req.word  = 9'(word);
    mem_req.wdata = data;
    mem_req_valid = 1'b1;
    @(negedge clk);
    mem_req_valid = 1'b0;
    mem_req       = '0;
    wait_for(WAIT_MEM_RSP, 100, "mem_rsp_valid");
    rdata = mem_rsp_rdata;
    @(negedge clk);
  endtask

  task automatic do_mem_write();
    int unsigned word;
    logic [31:0] data;
    logic [31:0] unused;
    word = next_word();
    data = next_word();
    wait_job_ready();
    mem_access(1'b1, MEM_CODE, word, data, unused);
  endtask

  task automatic do_mem_read();
    mem_sel_e sel;
    int unsigned word;
    logic [31:0] expected;
    logic [31:0] rdata;
    sel      = mem_sel_e'(next_word());
    word     = next_word();
    expected = next_word();
    wait_job_ready();
    mem_access(1'b0, sel, word, '0, rdata);
    if (rdata !== expected) begin
      fail($sformatf(
           "%s word %0d reads %08x, expected %08x",
           sel == MEM_CODE ? "memory code" : "residue",
           word,
           rdata,
           expected
           ));
    end
    checked_words++;
  endtask

  task automatic do_table();
    int unsigned prime;
    bit valid;
    prime = next_word();
    valid = next_word() != 0;
    wait_job_ready();
    if (table_valid !== valid || table_prime !== ChipW'(prime)) begin
      fail($sformatf(
           "table prime %0d valid %b, expected %0d valid %b", table_prime, table_valid, prime, valid
           ));
    end
  endtask

  task automatic do_abort();
    int unsigned delay;
    int unsigned waited;
    delay = next_word();
    repeat (delay) @(negedge clk);
    if (idle === 1'b1) begin
      fail("abort case found the unit already idle");
    end
    abort = 1'b1;
    @(negedge clk);
    abort  = 1'b0;
    waited = 0;
    while (idle !== 1'b1 || table_building !== 1'b0) begin
      @(negedge clk);
      waited++;
      if (waited > AbortIdleCycles) begin
        fail("not idle within 64 cycles of the abort");
      end
    end
    if (line_ready !== 1'b0) begin
      fail("line_ready still high after the abort");
    end
    job_pending = 1'b0;
  endtask

  initial begin
    string path;
    int unsigned op;
    cycle          = 0;
    cycle_limit    = 20_000_000;
    rst_n          = 1'b0;
    job            = '0;
    job_start      = 1'b0;
    abort          = 1'b0;
    pass_valid     = 1'b0;
    pass           = '0;
    step           = '0;
    mem_req_valid  = 1'b0;
    mem_req        = '0;
    cursor         = 0;
    code_len       = 1;
    job_pending    = 1'b0;
    line_base      = 0;
    line_quarters  = 0;
    checked_cycles = 0;
    checked_passes = 0;
    checked_words  = 0;
    step_min       = 0;
    void'($value$plusargs("max_cycles=%d", cycle_limit));
    void'($value$plusargs("step_min=%d", step_min));
    if (!$value$plusargs("case=%s", path)) begin
      fail("no +case=FILE given");
    end
    for (int unsigned i = 0; i < MaxWords; i++) begin
      commands[i] = 32'hFFFF_FFFF;
    end
    $readmemh(path, commands);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (idle !== 1'b1 || pass_ready !== 1'b1 || table_valid !== 1'b0) begin
      fail("not idle with an invalid table after reset");
    end
    forever begin
      op = next_word();
      unique case (op)
        OpJob:      do_job();
        OpChips:    do_chips();
        OpPass:     do_pass();
        OpMemWrite: do_mem_write();
        OpMemRead:  do_mem_read();
        OpTable:    do_table();
        OpAbort:    do_abort();
        OpEnd:      break;
        default:    fail($sformatf("unknown command %08x at word %0d of %s", op, cursor - 1, path));
      endcase
    end
    repeat (5) @(negedge clk);
    $display(
        "codegen: %0d branches, steps %0d to 3, %0d passes, %0d replay cycles, %0d window words",
        NumBranches, step_min, checked_passes, checked_cycles, checked_words);
    $display("TEST PASSED");
    $finish;
  end

endmodule
