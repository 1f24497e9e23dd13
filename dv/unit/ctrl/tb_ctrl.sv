// Control unit testbench: APB side against the register map, unit side against simple models

module tb_ctrl;
  import mrj_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned MaxApbWaits = 2000;
  localparam int unsigned MaxPasses = 4096;
  localparam int unsigned AbortBound = 256;
  localparam int unsigned IdleBound = 64;

  // Register offsets
  localparam logic [12:0] RegId = 13'h000;
  localparam logic [12:0] RegBuild = 13'h004;
  localparam logic [12:0] RegCtrl = 13'h008;
  localparam logic [12:0] RegStatus = 13'h00C;
  localparam logic [12:0] RegIrqStatus = 13'h010;
  localparam logic [12:0] RegIrqEnable = 13'h014;
  localparam logic [12:0] RegErrCode = 13'h018;
  localparam logic [12:0] RegFlushCount = 13'h01C;
  localparam logic [12:0] RegCapLen = 13'h020;
  localparam logic [12:0] RegCapTag = 13'h024;
  localparam logic [12:0] RegCapCount = 13'h028;
  localparam logic [12:0] RegSampleCount = 13'h02C;
  localparam logic [12:0] RegTablePrime = 13'h030;
  localparam logic [12:0] RegJobTag = 13'h040;
  localparam logic [12:0] RegThresh = 13'h0A4;
  localparam logic [12:0] RegResInfo = 13'h100;
  localparam logic [12:0] RegResNoise = 13'h104;
  localparam logic [12:0] RegResCycles = 13'h108;
  localparam logic [12:0] RegMemCode = 13'h800;
  localparam logic [12:0] RegResidue = 13'h1000;

  localparam logic [31:0] CmdPush = 32'h01;
  localparam logic [31:0] CmdAbort = 32'h02;
  localparam logic [31:0] CmdFlush = 32'h04;
  localparam logic [31:0] CmdCapture = 32'h08;
  localparam logic [31:0] CmdPop = 32'h10;

  // Field masks of the staging registers, from the register map
  localparam logic [31:0] StageMask[26] = '{
    32'h0000_FFFF,
    32'h0000_003F,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h0000_3FFF,
    32'h037F_1FFF,
    32'h0000_00FF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_7F7F,
    32'h7FFF_7FFF,
    32'h0000_1F0F,
    32'h0000_3FFF,
    32'hFFFF_FFFF
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_sync_n;

  always #5 clk = ~clk;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [12:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  // Unit side
  job_desc_t job;
  logic job_start;
  logic abort;
  logic cap_start;
  logic [CapLenW-1:0] cap_len;
  cap_status_t cap_status;
  logic pass_valid;
  logic pass_ready = 1'b0;
  pass_cmd_t pass;
  logic rd_valid;
  logic rd_ready = 1'b0;
  slot_cmd_t rd_cmd;
  logic blk_valid;
  logic blk_ready = 1'b0;
  blk_cmd_t blk;
  logic res_valid = 1'b0;
  logic res_ready;
  nc_result_t res = '0;
  logic mem_req_valid;
  logic mem_req_ready = 1'b0;
  mem_req_t mem_req;
  logic mem_rsp_valid = 1'b0;
  logic [31:0] mem_rsp_rdata = '0;
  logic [ChipW-1:0] table_prime = '0;
  logic table_valid = 1'b0;
  logic table_building = 1'b0;
  logic units_idle = 1'b1;

  mrj_rst_sync #(
    .Stages(2)
  ) u_rst_sync (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(rst_sync_n)
  );

  mrj_ctrl dut (
    .clk_i           (clk),
    .rst_ni          (rst_sync_n),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (3'b000),
    .pready_o        (pready),
    .prdata_o        (prdata),
    .pslverr_o       (pslverr),
    .irq_o           (irq),
    .job_o           (job),
    .job_start_o     (job_start),
    .abort_o         (abort),
    .cap_start_o     (cap_start),
    .cap_len_o       (cap_len),
    .cap_status_i    (cap_status),
    .pass_valid_o    (pass_valid),
    .pass_ready_i    (pass_ready),
    .pass_o          (pass),
    .rd_cmd_valid_o  (rd_valid),
    .rd_cmd_ready_i  (rd_ready),
    .rd_cmd_o        (rd_cmd),
    .blk_valid_o     (blk_valid),
    .blk_ready_i     (blk_ready),
    .blk_o           (blk),
    .res_valid_i     (res_valid),
    .res_ready_o     (res_ready),
    .res_i           (res),
    .mem_req_valid_o (mem_req_valid),
    .mem_req_ready_i (mem_req_ready),
    .mem_req_o       (mem_req),
    .mem_rsp_valid_i (mem_rsp_valid),
    .mem_rsp_rdata_i (mem_rsp_rdata),
    .table_prime_i   (table_prime),
    .table_valid_i   (table_valid),
    .table_building_i(table_building),
    .units_idle_i    (units_idle)
  );

  // Bookkeeping
  int unsigned cycle_count = 0;
  int unsigned checks = 0;
  int unsigned stall_pct = 30;
  int unsigned rng_state = 32'h1234_5678;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle_count);
    $fatal(1);
  endtask

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      fail(what);
    end
  endtask

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MaxCycles) begin
      fail("watchdog");
    end
  end

  // Reset must hold the APB slave
  always @(negedge clk) begin
    if (!rst_sync_n && pready !== 1'b0) begin
      fail("pready high during reset");
    end
  end

  // Unit models run on the rising edge like the design, so a handshake is
  // seen with the values the design sampled. Tasks change model state on the
  // falling edge only.

  // Capture model
  logic cap_busy = 1'b0;
  logic cap_valid = 1'b0;
  logic [CapLenW-1:0] cap_count = '0;
  logic [CapLenW-1:0] cap_target = '0;
  bit cap_hold = 1'b0;
  bit cap_set = 1'b0;
  logic cap_set_busy = 1'b0;
  logic cap_set_valid = 1'b0;
  logic [CapLenW-1:0] cap_set_count = '0;
  int unsigned cap_starts = 0;
  int unsigned aborts = 0;

  assign cap_status = '{
      busy: cap_busy,
      valid: cap_valid,
      length: cap_count,
      time_tag: 32'h0000_0100,
      sample_count: 32'h0000_5000
    };

  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (cap_busy && !cap_hold) begin
        cap_count <= cap_count + 1'b1;
        if (cap_count + 1'b1 == cap_target) begin
          cap_busy  <= 1'b0;
          cap_valid <= 1'b1;
        end
      end
      // Abort stops a capture in progress, a valid buffer stays valid
      if (abort) begin
        aborts++;
        if (cap_busy) begin
          cap_busy  <= 1'b0;
          cap_valid <= 1'b0;
        end
      end
      if (cap_start) begin
        cap_starts++;
        check(!cap_busy, "capture started while busy");
        cap_busy   <= 1'b1;
        cap_valid  <= 1'b0;
        cap_count  <= '0;
        cap_target <= cap_len;
      end
      if (cap_set) begin
        cap_busy  <= cap_set_busy;
        cap_valid <= cap_set_valid;
        cap_count <= cap_set_count;
      end
    end
  end

  // Front-end and back-end command recorders
  bit last_rd_taken = 1'b0;
  pass_cmd_t got_pass[MaxPasses];
  slot_cmd_t got_rd[MaxPasses];
  blk_cmd_t got_blk[MaxPasses];
  int unsigned n_pass = 0;
  int unsigned n_rd = 0;
  int unsigned n_blk = 0;
  bit front_stop = 1'b0;
  int unsigned job_starts = 0;
  job_desc_t started_job = '0;

  always @(posedge clk) begin
    if (job_start) begin
      started_job = job;
      job_starts++;
      check(!pass_valid, "pass command in the job start cycle");
    end
    if (pass_valid && pass_ready) begin
      check(n_pass < MaxPasses, "too many passes");
      got_pass[n_pass] = pass;
      n_pass++;
    end
    pass_ready <= !front_stop && !chance(stall_pct);
  end

  always @(posedge clk) begin
    if (rd_valid && rd_ready) begin
      check(n_rd < MaxPasses, "too many slot commands");
      got_rd[n_rd] = rd_cmd;
      n_rd++;
      last_rd_taken = last_rd_taken || rd_cmd.last_of_job;
    end
    rd_ready <= !chance(stall_pct);
  end

  // Noncoh model: one result after the last pass of the job, and the idle
  // flag of all units
  bit res_pending = 1'b0;
  bit res_hold = 1'b0;
  bit last_blk_taken = 1'b0;
  int unsigned res_delay = 0;
  nc_result_t res_value = '0;
  int unsigned idle_delay = 0;
  bit unit_busy = 1'b0;

  always @(posedge clk) begin
    if (blk_valid && blk_ready) begin
      check(n_blk < MaxPasses, "too many block commands");
      got_blk[n_blk] = blk;
      n_blk++;
      last_blk_taken = last_blk_taken || (blk.last_block && blk.last_pass);
    end
    // Noncoh cannot finish before corr has taken the last slot command
    if (last_blk_taken && last_rd_taken) begin
      last_blk_taken = 1'b0;
      last_rd_taken  = 1'b0;
      res_pending    = 1'b1;
      res_delay      = rnd() % 20;
    end
    blk_ready <= !chance(stall_pct);

    if (res_valid && res_ready) begin
      res_valid <= 1'b0;
      res_pending = 1'b0;
      unit_busy   = 1'b0;
    end else if (res_pending && !res_valid) begin
      if (res_delay != 0) begin
        res_delay--;
      end else if (!res_hold) begin
        res_valid <= 1'b1;
        res       <= res_value;
      end
    end

    if (job_start) begin
      unit_busy = 1'b1;
    end
    if (idle_delay != 0) begin
      idle_delay--;
      if (idle_delay == 0) begin
        unit_busy = 1'b0;
      end
    end
    if (abort && unit_busy) begin
      res_pending = 1'b0;
      last_blk_taken = 1'b0;
      last_rd_taken = 1'b0;
      res_valid <= 1'b0;
      idle_delay = 1 + rnd() % (IdleBound - 1);
    end
    units_idle <= !unit_busy;
  end

  // Codegen window model
  logic [31:0] memcode_words[MemCodeChips/32];
  logic [31:0] residue_words[512];
  int unsigned mem_rsp_delay = 0;
  bit mem_rsp_pending = 1'b0;
  int unsigned mem_writes = 0;

  always @(posedge clk) begin
    mem_rsp_valid <= 1'b0;
    if (mem_rsp_pending) begin
      if (mem_rsp_delay == 0) begin
        mem_rsp_valid <= 1'b1;
        mem_rsp_pending = 1'b0;
      end else begin
        mem_rsp_delay--;
      end
    end
    if (mem_req_valid && mem_req_ready) begin
      if (mem_req.write) begin
        check(mem_req.sel == MEM_CODE, "write request to the residue table");
        memcode_words[mem_req.word[6:0]] = mem_req.wdata;
        mem_writes++;
        mem_rsp_rdata <= 'x;
      end else begin
        mem_rsp_rdata <= (mem_req.sel == MEM_CODE) ? memcode_words[mem_req.word[6:0]] :
            residue_words[mem_req.word];
      end
      mem_rsp_pending = 1'b1;
      mem_rsp_delay   = rnd() % 4;
    end
    mem_req_ready <= !mem_rsp_pending && !chance(stall_pct);
  end

  // APB master. With apb_chain set the next transfer must follow at once,
  // its setup phase in the cycle after this one completes.
  int unsigned apb_waits = 0;
  bit apb_chain = 1'b0;

  task automatic apb(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      waits++;
      if (waits > MaxApbWaits) begin
        fail($sformatf("APB transfer to 0x%03h never completed", addr));
      end
    end
    rdata     = prdata;
    err       = pslverr;
    apb_waits = waits;
    if (!apb_chain) begin
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic wr(input logic [12:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    check(!err, $sformatf("write to 0x%03h refused", addr));
  endtask

  task automatic rd(input logic [12:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    check(!err, $sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic expect_read(input logic [12:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === want, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, want));
  endtask

  // A refused access: PSLVERR, ERR_CODE and IRQ_STATUS.ERROR
  task automatic expect_refused(input bit write, input logic [12:0] addr, input logic [31:0] data,
                                input err_e code, input string what);
    logic [31:0] rdata;
    bit err;
    apb(write, addr, data, 4'hF, rdata, err);
    check(err, $sformatf("%s: not refused", what));
    check(write || rdata == '0, $sformatf("%s: refused read returned data", what));
    expect_read(RegErrCode, 32'(code), what);
    rd(RegIrqStatus, rdata);
    check(rdata[2], $sformatf("%s: IRQ_STATUS.ERROR not set", what));
    wr(RegIrqStatus, 32'h4);
  endtask

  task automatic command(input logic [31:0] bits);
    wr(RegCtrl, bits);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic [31:0] status_word();
    return {
      18'b0,
      dut.result_present,
      32'(dut.queue_count) == QueueDepth,
      table_building,
      cap_valid,
      cap_busy,
      dut.job_running,
      1'b0,
      3'(dut.result_count),
      dut.queue_count
    };
  endfunction

  // Jobs
  function automatic job_desc_t base_job(input logic [15:0] tag);
    job_desc_t j = '0;
    j.tag            = tag;
    j.code_src       = CODE_LFSR;
    j.subcarrier     = SUB_NONE;
    j.code_len       = 14'd1023;
    j.seg_len        = 13'd64;
    j.seg_count      = 7'd4;
    j.fft_size       = FFT_16;
    j.repeats        = 8'd1;
    j.window_offset  = 16'd0;
    j.carr_start     = 32'h0100_0000;
    j.carr_step      = 32'h0001_0000;
    j.code_start     = 32'h4000_0000;
    j.code_step      = 32'h0000_0100;
    j.freq_count     = 7'd3;
    j.freq_step_bins = 7'd4;
    j.phase_start    = 15'd0;
    j.phase_count    = 15'd100;
    j.weil_prime     = 14'd1031;
    return j;
  endfunction

  function automatic logic [31:0] stage_word(input job_desc_t j, input int unsigned index);
    case (index)
      0: return 32'(j.tag);
      1: return {26'b0, j.weil_mode, j.scpc, j.subcarrier, j.code_src};
      2: return 32'(j.code_len);
      3: return 32'(j.lfsr_a.taps);
      4: return 32'(j.lfsr_a.init);
      5: return 32'(j.lfsr_a.out_mask);
      6: return 32'(j.lfsr_a.short_len);
      7: return 32'(j.lfsr_b.taps);
      8: return 32'(j.lfsr_b.init);
      9: return 32'(j.lfsr_b.out_mask);
      10: return 32'(j.lfsr_b.short_len);
      11: return 32'(j.weil_prime);
      12: return 32'(j.weil_index);
      13: return 32'(j.weil_pos);
      14: return {6'b0, j.fft_size, 1'b0, j.seg_count, 3'b0, j.seg_len};
      15: return 32'(j.repeats);
      16: return 32'(j.window_offset);
      17: return j.carr_start;
      18: return j.carr_step;
      19: return j.code_start;
      20: return j.code_step;
      21: return {17'b0, j.freq_step_bins, 1'b0, j.freq_count};
      22: return {1'b0, j.phase_count, 1'b0, j.phase_start};
      23: return {19'b0, j.nc_shift, 4'b0, j.coh_shift};
      24: return {18'b0, j.excl_bin, j.excl_phase};
      default: return {j.thresh_12, j.thresh_pn};
    endcase
  endfunction

  task automatic stage(input job_desc_t j);
    for (int unsigned i = 0; i < 26; i++) begin
      wr(RegJobTag + 13'(4 * i), stage_word(j, i));
    end
  endtask

  task automatic push(output bit err, output logic [3:0] code);
    logic [31:0] rdata;
    apb(1'b1, RegCtrl, CmdPush, 4'hF, rdata, err);
    code = ERR_NONE;
    if (err) begin
      rd(RegErrCode, rdata);
      code = rdata[3:0];
      wr(RegIrqStatus, 32'h4);
    end
  endtask

  task automatic expect_push(input job_desc_t j, input err_e want, input string what);
    bit err;
    logic [3:0] code;
    logic [3:0] queued_before;
    stage(j);
    queued_before = dut.queue_count;
    push(err, code);
    check(code == want, $sformatf("push %s: error code %0d, expected %0d", what, code, want));
    check(err == (want != ERR_NONE), $sformatf("push %s: PSLVERR %0d", what, err));
    check(dut.queue_count == queued_before + 4'(want == ERR_NONE), $sformatf(
          "push %s: queue count", what));
  endtask

  task automatic flush_queue(input logic [3:0] want);
    command(CmdFlush);
    expect_read(RegFlushCount, 32'(want), "FLUSH_COUNT");
    check(dut.queue_count == 0, "queue not empty after flush");
  endtask

  task automatic force_capture(input bit busy, input bit valid, input int unsigned length);
    @(negedge clk);
    cap_set_busy  = busy;
    cap_set_valid = valid;
    cap_set_count = CapLenW'(length);
    cap_set       = 1'b1;
    @(negedge clk);
    cap_set = 1'b0;
  endtask

  task automatic set_capture(input bit valid, input int unsigned length);
    force_capture(1'b0, valid, length);
  endtask

  task automatic wait_results(input int unsigned count);
    int unsigned waited = 0;
    while (32'(dut.result_count) < count) begin
      @(negedge clk);
      waited++;
      if (waited > 100_000) begin
        fail("result never written");
      end
    end
  endtask

  task automatic pop_result(output logic [31:0] info, output logic [31:0] cycles);
    rd(RegResInfo, info);
    rd(RegResCycles, cycles);
    command(CmdPop);
  endtask

  // Reference command stream, written straight from the loop definition
  pass_cmd_t exp_pass[MaxPasses];
  slot_cmd_t exp_rd[MaxPasses];
  blk_cmd_t exp_blk[MaxPasses];
  int unsigned n_exp = 0;

  task automatic reference(input job_desc_t j);
    int n = 16 << j.fft_size;
    bit tiled = (int'(j.freq_step_bins) == n);
    int groups = (int'(j.phase_count) + NumBranches - 1) / NumBranches;
    int halves = j.scpc ? 2 : 1;
    int f_low = tiled ? -1 : 0;
    int f_high = tiled ? int'(j.freq_count) : int'(j.freq_count) - 1;
    int two_c = 2 * int'(j.code_len);
    int window = int'(j.seg_count) * int'(j.seg_len);
    n_exp = 0;
    for (int g = 0; g < groups; g++) begin
      for (int f = f_low; f <= f_high; f++) begin
        for (int h = 0; h < halves; h++) begin
          for (int r = 0; r < int'(j.repeats); r++) begin
            pass_cmd_t p;
            blk_cmd_t b;
            int left = int'(j.phase_count) - NumBranches * g;
            p.seek           = (f == f_low) && (h == 0) && (r == 0);
            p.first_window   = (r == 0);
            p.group_phase    = PhaseW'((int'(j.phase_start) + NumBranches * g) % two_c);
            p.carr_word      = 32'(longint'(j.carr_start) + longint'(f) * longint'(j.carr_step));
            p.code_word      = 32'(longint'(j.code_start) + longint'(f) * longint'(j.code_step));
            p.subcarrier     = j.scpc ? (h == 0 ? SUB_SINE : SUB_COSINE) : j.subcarrier;
            p.window_start   = 16'(int'(j.window_offset) + r * window);
            b.first_pass     = (h == 0) && (r == 0);
            b.last_pass      = (h == halves - 1) && (r == int'(j.repeats) - 1);
            b.last_block     = (g == groups - 1) && (f == f_high);
            b.guard_low      = tiled && (f == -1);
            b.guard_high     = tiled && (f == int'(j.freq_count));
            b.point          = PointW'(f);
            b.group_phase    = p.group_phase;
            b.valid_branches = BranchCountW'(left < NumBranches ? left : NumBranches);
            exp_pass[n_exp]  = p;
            exp_blk[n_exp]   = b;
            exp_rd[n_exp]    = '{last_of_job: b.last_block && b.last_pass};
            n_exp++;
          end
        end
      end
    end
  endtask

  // Run one job to its result and compare every command
  task automatic run_and_compare(input job_desc_t j, input string what);
    bit err;
    logic [3:0] code;
    logic [31:0] info;
    logic [31:0] cycles;
    logic [31:0] data;
    int unsigned results;
    reference(j);
    n_pass = 0;
    n_rd = 0;
    n_blk = 0;
    res_value = '0;
    res_value.noise = rnd();
    res_value.detected = 1'b1;
    res_value.peaks[0] = '{
      valid: 1'b1,
      value: 16'(rnd()),
      point: 7'd2,
      bin: -7'sd3,
      phase: 15'(rnd())
    };
    res_value.peaks[2] = '{
      valid: 1'b1,
      value: 16'(rnd()),
      point: 7'd1,
      bin: 7'sd5,
      phase: 15'(rnd())
    };
    results = 32'(dut.result_count);
    stage(j);
    push(err, code);
    check(!err, $sformatf("%s: push refused with %0d", what, code));
    wait_results(results + 1);
    check(started_job == j, $sformatf(
          "%s: descriptor at job start is %p, expected %p", what, started_job, j));
    check(n_pass == n_exp, $sformatf("%s: %0d passes, expected %0d", what, n_pass, n_exp));
    check(n_rd == n_exp, $sformatf("%s: %0d slot commands, expected %0d", what, n_rd, n_exp));
    check(n_blk == n_exp, $sformatf("%s: %0d block commands, expected %0d", what, n_blk, n_exp));
    for (int unsigned i = 0; i < n_exp; i++) begin
      check(got_pass[i] == exp_pass[i], $sformatf(
            "%s: pass %0d is %p, expected %p", what, i, got_pass[i], exp_pass[i]));
      check(got_rd[i] == exp_rd[i], $sformatf("%s: slot command %0d", what, i));
      check(got_blk[i] == exp_blk[i], $sformatf(
            "%s: block command %0d is %p, expected %p", what, i, got_blk[i], exp_blk[i]));
    end
    if (results == 0) begin
      rd(RegResInfo, info);
      check(info == {1'b1, 9'b0, 1'b0, 1'b1, 1'b0, STATUS_DONE, j.tag}, $sformatf(
            "%s: RES_INFO 0x%08h", what, info));
      expect_read(RegResNoise, res_value.noise, "RES_NOISE");
      expect_read(13'h10C, {1'b1, 15'b0, res_value.peaks[0].value}, "RES_PEAK0_VALUE");
      expect_read(13'h110, {1'b0, 7'd2, 1'b0, 7'h7D, 1'b0, res_value.peaks[0].phase},
                  "RES_PEAK0_POS");
      expect_read(13'h114, 32'h0, "RES_PEAK1_VALUE");
      expect_read(13'h11C, {1'b1, 15'b0, res_value.peaks[2].value}, "RES_PEAK2_VALUE");
      expect_read(13'h120, {1'b0, 7'd1, 1'b0, 7'h05, 1'b0, res_value.peaks[2].phase},
                  "RES_PEAK2_POS");
      rd(RegResCycles, cycles);
      check(cycles > n_exp, $sformatf("%s: RES_CYCLES %0d too small", what, cycles));
      command(CmdPop);
      rd(RegStatus, data);
      check(data[6:4] == 0, "result left after pop");
    end
  endtask

  // Tests
  task automatic test_reset_access();
    logic [31:0] data;
    bit err;
    // Transfer started during reset completes once the reset has released
    rst_n = 1'b0;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = RegId;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles(3);
    check(pready === 1'b0, "pready during reset");
    rst_n = 1'b1;
    wait_cycles(1);
    check(pready === 1'b0, "pready in the first cycle after reset");
    while (pready !== 1'b1) begin
      @(negedge clk);
      check(cycle_count < 100, "transfer across reset never completed");
    end
    check(prdata == 32'h4D52_4A31 && !pslverr, "ID read across reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // Transfer whose setup phase is the first cycle after rst_ni rises
    wait_cycles(2);
    rst_n = 1'b0;
    wait_cycles(2);
    @(posedge clk);
    #1 rst_n = 1'b1;
    apb(1'b1, RegJobTag, 32'h0000_BEEF, 4'hF, data, err);
    check(!err && apb_waits > 0, "write in the first cycle after reset");
    expect_read(RegJobTag, 32'h0000_BEEF, "JOB_TAG written in the first cycle after reset");
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(3);
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    expect_read(RegId, 32'h4D52_4A31, "ID");
    expect_read(RegBuild, {8'($clog2(CapSamples)), 8'(MaxSegs), 16'(NumBranches)}, "BUILD");
    expect_read(RegCtrl, 32'h0, "CTRL");
    expect_read(RegStatus, 32'h0, "STATUS");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE");
    expect_read(RegErrCode, 32'h0, "ERR_CODE");
    expect_read(RegFlushCount, 32'h0, "FLUSH_COUNT");
    expect_read(RegCapLen, 32'h0, "CAP_LEN");
    expect_read(RegCapTag, 32'h100, "CAP_TAG");
    expect_read(RegCapCount, 32'h0, "CAP_COUNT");
    expect_read(RegSampleCount, 32'h5000, "SAMPLE_COUNT");
    expect_read(RegTablePrime, 32'h0, "TABLE_PRIME");
    for (int unsigned i = 0; i < 26; i++) begin
      expect_read(RegJobTag + 13'(4 * i), 32'h0, $sformatf("staging register %0d", i));
    end
    for (int unsigned i = 0; i < 11; i++) begin
      expect_read(RegResInfo + 13'(4 * i), 32'h0, $sformatf("result register %0d", i));
    end
    check(irq === 1'b0, "irq after reset");
    rd(RegStatus, data);
  endtask

  task automatic test_strobes();
    logic [31:0] value;
    logic [31:0] want;
    logic [ 3:0] strb;
    logic [31:0] mask;
    for (int unsigned i = 0; i < 26; i++) begin
      logic [12:0] addr = RegJobTag + 13'(4 * i);
      wr(addr, 32'hFFFF_FFFF);
      expect_read(addr, StageMask[i], $sformatf("staging %0d all ones", i));
      want = StageMask[i];
      repeat (3) begin
        value = rnd();
        strb  = 4'(rnd());
        mask  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        wr(addr, value, strb);
        want = ((want & ~mask) | (value & mask)) & StageMask[i];
        expect_read(addr, want, $sformatf("staging %0d with strobes %b", i, strb));
      end
      wr(addr, 32'h0);
    end
    wr(RegCapLen, 32'hFFFF_FFFF);
    expect_read(RegCapLen, 32'h0001_FFFF, "CAP_LEN all ones");
    wr(RegCapLen, 32'h0000_0000, 4'b1011);
    expect_read(RegCapLen, 32'h0001_0000, "CAP_LEN with strobes");
    wr(RegIrqEnable, 32'hFFFF_FFFF, 4'b1110);
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE without byte 0");
    wr(RegIrqEnable, 32'hFFFF_FFFF);
    expect_read(RegIrqEnable, 32'h7, "IRQ_ENABLE");
    wr(RegIrqEnable, 32'h0);
    wr(RegCapLen, 32'h0);
    // CTRL without byte 0 does nothing and is not refused
    wr(RegCtrl, CmdCapture, 4'b1110);
    check(cap_starts == 0, "CTRL acted without pstrb[0]");
  endtask

  task automatic test_refusals();
    logic [31:0] data;
    bit err;
    expect_refused(1'b0, 13'h034, '0, ERR_UNMAPPED, "read 0x034");
    expect_refused(1'b1, 13'h03C, 32'h1, ERR_UNMAPPED, "write 0x03C");
    expect_refused(1'b0, 13'h0A8, '0, ERR_UNMAPPED, "read 0x0A8");
    expect_refused(1'b0, 13'h12C, '0, ERR_UNMAPPED, "read 0x12C");
    expect_refused(1'b0, 13'h7FC, '0, ERR_UNMAPPED, "read 0x7FC");
    expect_refused(1'b0, 13'hA00, '0, ERR_UNMAPPED, "read 0xA00");
    expect_refused(1'b0, 13'h1800, '0, ERR_UNMAPPED, "read 0x1800");
    expect_refused(1'b1, 13'h1FFC, 32'h1, ERR_UNMAPPED, "write 0x1FFC");
    expect_refused(1'b1, RegId, 32'h1, ERR_READ_ONLY, "write ID");
    expect_refused(1'b1, RegStatus, 32'hFF, ERR_READ_ONLY, "write STATUS");
    expect_refused(1'b1, RegErrCode, 32'h0, ERR_READ_ONLY, "write ERR_CODE");
    expect_refused(1'b1, RegSampleCount, 32'h0, ERR_READ_ONLY, "write SAMPLE_COUNT");
    expect_refused(1'b1, RegResInfo, 32'h1, ERR_READ_ONLY, "write RES_INFO");
    expect_refused(1'b1, 13'h128, 32'h1, ERR_READ_ONLY, "write RES_PEAK3_POS");
    expect_refused(1'b1, RegResidue, 32'h1, ERR_READ_ONLY, "write RESIDUE");
    expect_read(RegErrCode, 32'(ERR_READ_ONLY), "ERR_CODE keeps the last reason");
    expect_read(RegId, 32'h4D52_4A31, "ID unchanged");
    expect_refused(1'b1, RegCtrl, 32'h0, ERR_FIELD, "CTRL with no bit");
    expect_refused(1'b1, RegCtrl, CmdPush | CmdFlush, ERR_FIELD, "CTRL with two bits");
    expect_refused(1'b1, RegCtrl, CmdPop, ERR_RESULT_EMPTY, "pop on empty");
    check(dut.queue_count == 0, "queue changed by a refused CTRL write");

    // IRQ: error sets the bit, irq_o follows the enable one cycle later
    apb(1'b0, 13'h034, '0, '0, data, err);
    wait_cycles(2);
    check(irq === 1'b0, "irq_o for a disabled ERROR");
    wr(RegIrqEnable, 32'h4);
    expect_refused(1'b0, 13'h034, '0, ERR_UNMAPPED, "read 0x034 again");
    wait_cycles(1);
    check(irq === 1'b0, "irq_o after the error bit was cleared");
    apb(1'b0, 13'h034, '0, '0, data, err);
    check(err, "unmapped read not refused");
    wait_cycles(1);
    check(irq === 1'b1, "irq_o for ERROR");
    wr(RegIrqStatus, 32'h4);
    wait_cycles(1);
    check(irq === 1'b0, "irq_o after clearing ERROR");
    wr(RegIrqEnable, 32'h0);
  endtask

  task automatic test_push_checks();
    job_desc_t j;
    job_desc_t b;
    // Hold the queue: jobs do not start while a capture is in progress
    cap_hold = 1'b1;
    force_capture(1'b1, 1'b0, 0);
    b = base_job(16'h0001);
    expect_push(b, ERR_NONE, "base");

    j = b;
    j.code_src = CODE_MEMORY;
    j.code_len = 14'd4096;
    expect_push(j, ERR_NONE, "memory C 4096");
    j = b;
    j.code_src = CODE_MEMORY;
    j.code_len = 14'd4097;
    expect_push(j, ERR_FIELD, "memory C 4097");
    j = b;
    j.code_src = code_src_e'(2'd3);
    expect_push(j, ERR_FIELD, "code source 3");
    j = b;
    j.subcarrier = SUB_COSINE;
    expect_push(j, ERR_NONE, "cosine");
    j = b;
    j.subcarrier = subcarrier_e'(2'd3);
    expect_push(j, ERR_FIELD, "sub-carrier 3");
    j = b;
    j.scpc = 1'b1;
    expect_push(j, ERR_FIELD, "SCPC without sub-carrier");
    j = b;
    j.scpc = 1'b1;
    j.subcarrier = SUB_SINE;
    j.code_start = 32'h6000_0000;
    j.code_step = '0;
    expect_push(j, ERR_NONE, "SCPC code word 0x60000000");
    j.code_start = 32'h6000_0001;
    expect_push(j, ERR_CODE_STEP, "SCPC code word 0x60000001");
    flush_queue(4'd4);

    j = b;
    j.code_len = 14'd0;
    expect_push(j, ERR_FIELD, "C 0");
    j = b;
    j.code_len = 14'd1;
    j.phase_count = 15'd2;
    j.phase_start = 15'd1;
    expect_push(j, ERR_NONE, "C 1");
    j = b;
    j.code_len = 14'd16383;
    expect_push(j, ERR_NONE, "C 16383");
    j = b;
    j.code_src = CODE_WEIL;
    j.weil_prime = 14'd3;
    expect_push(j, ERR_NONE, "prime 3");
    j = b;
    j.code_src = CODE_WEIL;
    j.weil_prime = 14'd1;
    expect_push(j, ERR_FIELD, "prime 1");
    j = b;
    j.code_src = CODE_WEIL;
    j.weil_prime = 14'd2;
    expect_push(j, ERR_FIELD, "prime 2");
    j = b;
    j.code_src = CODE_WEIL;
    j.weil_prime = 14'd16383;
    expect_push(j, ERR_NONE, "prime 16383");
    j = b;
    j.code_src = CODE_WEIL;
    j.weil_prime = 14'd1030;
    expect_push(j, ERR_FIELD, "even prime");
    j = b;
    j.weil_prime = 14'd0;
    expect_push(j, ERR_NONE, "prime ignored without Weil");
    flush_queue(4'd5);

    j = b;
    j.seg_len = 13'd32;
    expect_push(j, ERR_NONE, "M 32");
    j = b;
    j.seg_len = 13'd31;
    expect_push(j, ERR_FIELD, "M 31");
    j = b;
    j.seg_len = 13'd4096;
    expect_push(j, ERR_NONE, "M 4096");
    j = b;
    j.seg_len = 13'd4097;
    expect_push(j, ERR_FIELD, "M 4097");
    j = b;
    j.seg_count = 7'd1;
    expect_push(j, ERR_NONE, "L 1");
    j = b;
    j.seg_count = 7'd0;
    expect_push(j, ERR_FIELD, "L 0");
    j = b;
    j.seg_count = 7'd16;
    expect_push(j, ERR_NONE, "L 16 with N 16");
    j = b;
    j.seg_count = 7'd17;
    expect_push(j, ERR_FIELD, "L 17 with N 16");
    j = b;
    j.fft_size = FFT_64;
    j.seg_count = 7'(MaxSegs);
    expect_push(j, ERR_NONE, "L at the build maximum");
    j = b;
    j.fft_size = FFT_64;
    j.seg_count = 7'(MaxSegs + 1);
    expect_push(j, ERR_FIELD, "L above the maximum");
    j = b;
    j.fft_size = fft_size_e'(2'd3);
    expect_push(j, ERR_FIELD, "FFT size 3");
    flush_queue(4'd5);

    j = b;
    j.repeats = 8'd0;
    expect_push(j, ERR_FIELD, "R 0");
    j = b;
    j.repeats = 8'd255;
    expect_push(j, ERR_NONE, "R 255");
    j = b;
    j.freq_count = 7'd0;
    expect_push(j, ERR_FIELD, "P 0");
    j = b;
    j.freq_count = 7'd127;
    j.code_step = '0;
    expect_push(j, ERR_NONE, "P 127");
    j = b;
    j.freq_step_bins = 7'd0;
    expect_push(j, ERR_FIELD, "S 0");
    j = b;
    j.freq_step_bins = 7'd2;
    expect_push(j, ERR_NONE, "S 2");
    j = b;
    j.freq_step_bins = 7'd3;
    expect_push(j, ERR_FIELD, "S odd");
    j = b;
    j.seg_count = 7'd16;
    j.freq_step_bins = 7'd16;
    expect_push(j, ERR_NONE, "S = N with L = N");
    j = b;
    j.freq_step_bins = 7'd18;
    expect_push(j, ERR_FIELD, "S above N");
    j = b;
    j.phase_start = 15'd2045;
    expect_push(j, ERR_NONE, "h0 2C-1");
    j = b;
    j.phase_start = 15'd2046;
    expect_push(j, ERR_FIELD, "h0 2C");
    j = b;
    j.phase_count = 15'd0;
    expect_push(j, ERR_FIELD, "Nh 0");
    j = b;
    j.phase_count = 15'd2046;
    expect_push(j, ERR_NONE, "Nh 2C");
    j = b;
    j.phase_count = 15'd2047;
    expect_push(j, ERR_FIELD, "Nh 2C+1");
    flush_queue(4'd6);

    // Code words at the extreme points, computed without wrap-around
    j = b;
    j.code_start = 32'hC000_0000;
    j.code_step = '0;
    expect_push(j, ERR_NONE, "code word 0xC0000000");
    j.code_start = 32'hC000_0001;
    expect_push(j, ERR_CODE_STEP, "code word 0xC0000001");
    j = b;
    j.seg_count = 7'd16;
    j.code_start = '0;
    j.code_step = 32'h0C00_0000;
    j.freq_count = 7'd17;
    expect_push(j, ERR_NONE, "last point at 0xC0000000");
    j.freq_step_bins = 7'd16;
    expect_push(j, ERR_CODE_STEP, "upper guard point past the limit");
    j.freq_count = 7'd16;
    expect_push(j, ERR_CODE_STEP, "lower guard point below 0");
    j.code_start = 32'h0C00_0000;
    j.freq_count = 7'd15;
    expect_push(j, ERR_NONE, "both guard points at the limits");
    j = b;
    j.code_start = 32'h100;
    j.code_step = 32'hFFFF_FFF0;
    j.freq_count = 7'd17;
    expect_push(j, ERR_NONE, "negative step down to 0");
    j.freq_count = 7'd18;
    expect_push(j, ERR_CODE_STEP, "negative step below 0");
    j = b;
    j.code_start = 32'hFFFF_FF00;
    j.code_step = 32'h0000_0100;
    j.freq_count = 7'd2;
    expect_push(j, ERR_CODE_STEP, "word that would wrap to 0");
    flush_queue(4'd4);

    // Order of the checks
    j = b;
    j.repeats = 8'd0;
    j.code_start = 32'hF000_0000;
    expect_push(j, ERR_FIELD, "field before code word");
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      expect_push(b, ERR_NONE, "filling the queue");
    end
    expect_read(RegStatus, 32'h0000_1208, "STATUS with a full queue");
    expect_push(b, ERR_QUEUE_FULL, "ninth job");
    expect_push(j, ERR_QUEUE_FULL, "queue full before field");
    flush_queue(4'd8);
    force_capture(1'b0, 1'b0, 0);
    cap_hold = 1'b0;
  endtask

  task automatic test_capture_command();
    logic [31:0] data;
    set_capture(1'b0, 0);
    wr(RegCapLen, 32'h0);
    expect_refused(1'b1, RegCtrl, CmdCapture, ERR_FIELD, "capture of length 0");
    wr(RegCapLen, 32'(CapSamples + 1));
    expect_refused(1'b1, RegCtrl, CmdCapture, ERR_FIELD, "capture above the buffer");
    wr(RegCapLen, 32'(CapSamples));
    cap_hold = 1'b1;
    command(CmdCapture);
    check(cap_starts == 1 && cap_target == CapLenW'(CapSamples), "capture start");
    expect_refused(1'b1, RegCtrl, CmdCapture, ERR_BUSY, "capture while capturing");
    rd(RegStatus, data);
    check(data[9] && !data[10], "STATUS during capture");
    wr(RegCapLen, 32'd200);
    cap_hold = 1'b0;
    command(CmdAbort);
    wait_cycles(2);
    check(aborts == 1 && !cap_busy && !cap_valid, "abort of a capture");
    wr(RegIrqEnable, 32'h2);
    command(CmdCapture);
    wait_cycles(210);
    rd(RegStatus, data);
    check(!data[9] && data[10], "STATUS after capture");
    expect_read(RegCapCount, 32'd200, "CAP_COUNT");
    expect_read(RegIrqStatus, 32'h2, "CAPTURE_DONE");
    check(irq === 1'b1, "irq_o for CAPTURE_DONE");
    wr(RegIrqStatus, 32'h2);
    wr(RegIrqEnable, 32'h0);
    // Abort with nothing running has no effect
    command(CmdAbort);
    wait_cycles(3);
    check(aborts == 1, "abort with nothing running");
  endtask

  task automatic test_immediate_results();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] info;
    logic [31:0] cycles;
    // No capture
    set_capture(1'b0, 0);
    j = base_job(16'hA001);
    stage(j);
    wr(RegIrqEnable, 32'h1);
    push(err, code);
    check(!err, "push without capture");
    wait_results(1);
    wait_cycles(2);
    check(irq === 1'b1, "irq_o for RESULT");
    pop_result(info, cycles);
    check(info == {1'b1, 12'b0, 3'(STATUS_NO_CAPTURE), 16'hA001}, $sformatf(
          "NO_CAPTURE result 0x%08h", info));
    check(cycles > 0 && cycles < 40, $sformatf("NO_CAPTURE cycles %0d", cycles));
    expect_read(RegIrqStatus, 32'h1, "IRQ_STATUS.RESULT");
    wr(RegIrqStatus, 32'h1);
    wr(RegIrqEnable, 32'h0);
    check(job_starts == 0 && n_pass == 0, "units saw a job without capture");

    // Window: offset + R x L x M against CAP_COUNT
    set_capture(1'b1, 1000);
    j = base_job(16'hA002);
    j.window_offset = 16'd491;
    j.seg_len = 13'd85;
    j.seg_count = 7'd3;
    j.repeats = 8'd2;
    stage(j);
    push(err, code);
    wait_results(1);
    pop_result(info, cycles);
    check(info[18:0] == {3'(STATUS_BAD_WINDOW), 16'hA002}, $sformatf(
          "BAD_WINDOW result 0x%08h", info));
    check(info[31] && info[21:20] == 2'b00, "BAD_WINDOW flags");
    expect_read(RegResInfo, 32'h0, "RES_INFO with an empty FIFO");
    j.window_offset = 16'd490;
    j.tag = 16'hA003;
    run_and_compare(j, "window ending at CAP_COUNT");
  endtask

  task automatic test_command_order();
    job_desc_t j;
    set_capture(1'b1, CapSamples);
    // Tiled job with guard points and three groups, the first phase near the end of the code
    j = base_job(16'hB001);
    j.code_len = 14'(NumBranches + NumBranches / 2 + 7);
    j.phase_start = 15'(2 * int'(j.code_len) - 20);
    j.phase_count = 15'(2 * NumBranches + 40);
    j.fft_size = FFT_16;
    j.seg_count = 7'd16;
    j.freq_step_bins = 7'd16;
    j.freq_count = 7'd2;
    j.carr_start = 32'h0000_0010;
    j.carr_step = 32'h8000_0001;
    j.code_start = 32'h0001_0000;
    j.code_step = 32'h0000_1000;
    j.window_offset = 16'd100;
    run_and_compare(j, "tiled job");

    // SCPC job with two repeats, overlapped points
    j = base_job(16'hB002);
    j.subcarrier = SUB_SINE;
    j.scpc = 1'b1;
    j.repeats = 8'd2;
    j.freq_count = 7'd3;
    j.freq_step_bins = 7'd4;
    j.fft_size = FFT_32;
    j.seg_count = 7'd20;
    j.seg_len = 13'd100;
    j.window_offset = 16'd7;
    j.code_start = 32'h3000_0000;
    j.code_step = 32'hFF00_0000;
    j.carr_step = 32'hFFFF_0000;
    run_and_compare(j, "SCPC job");

    // SCPC with guard points, two groups and every descriptor field set
    j = base_job(16'hB004);
    j.subcarrier = SUB_COSINE;
    j.scpc = 1'b1;
    j.weil_mode = WEIL_TRUNCATE;
    j.lfsr_a = '{taps: 14'h204, init: 14'h3FF, out_mask: 14'h200, short_len: 14'h1234};
    j.lfsr_b = '{taps: 14'h3A6, init: 14'h2AA, out_mask: 14'h022, short_len: 14'h0ABC};
    j.weil_prime = 14'd10223;
    j.weil_index = 14'd1234;
    j.weil_pos = 14'd777;
    j.fft_size = FFT_64;
    j.seg_count = 7'd64;
    j.seg_len = 13'd50;
    j.repeats = 8'd2;
    j.freq_count = 7'd2;
    j.freq_step_bins = 7'd64;
    j.phase_start = 15'd2000;
    j.phase_count = 15'(NumBranches + 1);
    j.window_offset = 16'd3;
    j.carr_start = 32'hDEAD_BEEF;
    j.carr_step = 32'h1357_9BDF;
    j.code_start = 32'h3000_0000;
    j.code_step = 32'h1000_0000;
    j.coh_shift = 4'd9;
    j.nc_shift = 5'd17;
    j.excl_phase = 8'd200;
    j.excl_bin = 6'd33;
    j.thresh_pn = 16'hA5A5;
    j.thresh_12 = 16'h5A5A;
    run_and_compare(j, "SCPC job with guard points");

    // Two full groups, the second starting exactly at 2C, so at phase 0
    j = base_job(16'hB003);
    j.code_len = 14'(NumBranches);
    j.phase_count = 15'(2 * NumBranches);
    j.phase_start = 15'(NumBranches);
    j.freq_count = 7'd1;
    j.repeats = 8'd3;
    j.subcarrier = SUB_COSINE;
    run_and_compare(j, "two full groups");
  endtask

  task automatic test_result_fifo_full();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] info;
    logic [31:0] cycles;
    set_capture(1'b0, 0);
    j = base_job(16'hC000);
    for (int unsigned i = 0; i < ResultDepth + 2; i++) begin
      j.tag = 16'(16'hC000 + i);
      stage(j);
      push(err, code);
      check(!err, "push for the FIFO test");
    end
    wait_results(ResultDepth);
    wait_cycles(50);
    check(dut.result_count == 3'(ResultDepth), "result FIFO count");
    check(dut.queue_count == 2 && !dut.job_running, "a job started with the result FIFO full");
    expect_read(RegStatus, 32'h0000_2042, "STATUS with a full result FIFO");
    for (int unsigned i = 0; i < ResultDepth + 2; i++) begin
      wait_results(1);
      pop_result(info, cycles);
      check(info[15:0] == 16'(16'hC000 + i), $sformatf("result order: tag 0x%04h", info[15:0]));
      check(info[18:16] == STATUS_NO_CAPTURE, "FIFO test status");
    end
    check(dut.result_count == 0 && dut.queue_count == 0, "FIFO test end state");
  endtask

  task automatic test_abort_and_flush();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] info;
    logic [31:0] cycles;
    int unsigned waited;
    set_capture(1'b1, CapSamples);
    wr(RegIrqStatus, 32'h7);
    wr(RegIrqEnable, 32'h1);
    // Long job held by a stopped front end, three more behind it
    j = base_job(16'hD000);
    j.phase_count = 15'd2000;
    j.freq_count = 7'd60;
    j.code_step = '0;
    front_stop = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      j.tag = 16'(16'hD000 + i);
      stage(j);
      push(err, code);
      check(!err, "push for the abort test");
    end
    wait_cycles(30);
    check(dut.job_running && dut.queue_count == 3, "abort test: job not running");
    expect_refused(1'b1, RegCtrl, CmdCapture, ERR_BUSY, "capture while a job runs");
    command(CmdAbort);
    waited = 0;
    while (irq !== 1'b1) begin
      @(negedge clk);
      waited++;
      check(waited < AbortBound + 10, "abort result never written");
    end
    // irq_o rises two cycles after the result write
    check(waited - 2 <= AbortBound, $sformatf("abort took %0d cycles", waited - 2));
    front_stop = 1'b0;
    pop_result(info, cycles);
    check(info[18:0] == {3'(STATUS_ABORTED), 16'hD000}, $sformatf("ABORTED result 0x%08h", info));
    wr(RegIrqStatus, 32'h1);
    wait_cycles(20);
    check(dut.job_running && dut.queue_count == 2, "next job did not start after the abort");
    command(CmdFlush);
    expect_read(RegFlushCount, 32'd2, "FLUSH_COUNT with a running job");
    check(dut.job_running, "flush touched the running job");
    command(CmdAbort);
    wait_results(1);
    pop_result(info, cycles);
    check(info[18:0] == {3'(STATUS_ABORTED), 16'hD001}, $sformatf(
          "second ABORTED result 0x%08h", info));
    wait_cycles(20);
    check(!dut.job_running && dut.queue_count == 0, "jobs left after flush");
    command(CmdFlush);
    expect_read(RegFlushCount, 32'd0, "FLUSH_COUNT of an empty queue");
    wr(RegIrqEnable, 32'h0);
    wr(RegIrqStatus, 32'h7);
  endtask

  task automatic test_windows();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] data;
    for (int unsigned i = 0; i < 512; i++) begin
      residue_words[i] = rnd();
    end
    for (int unsigned i = 0; i < MemCodeChips / 32; i++) begin
      memcode_words[i] = '0;
    end
    wr(RegMemCode + 13'h10, 32'h1234_5678);
    expect_read(RegMemCode + 13'h10, 32'h1234_5678, "MEMCODE[4]");
    check(memcode_words[4] == 32'h1234_5678, "MEMCODE write reached codegen");
    wr(RegMemCode + 13'h10, 32'hAABB_CCDD, 4'b0101);
    expect_read(RegMemCode + 13'h10, 32'h12BB_56DD, "MEMCODE[4] after a partial write");
    wr(RegMemCode + 13'h1FC, 32'hFFFF_0000);
    expect_read(RegMemCode + 13'h1FC, 32'hFFFF_0000, "last MEMCODE word");
    expect_read(RegResidue + 13'h7FC, residue_words[511], "last RESIDUE word");
    expect_read(RegResidue + 13'h24, residue_words[9], "RESIDUE[9]");
    table_prime = 14'd1031;
    table_valid = 1'b1;
    expect_read(RegTablePrime, 32'h8000_0407, "TABLE_PRIME");
    table_building = 1'b1;
    expect_refused(1'b0, RegResidue, '0, ERR_TABLE_BUSY, "RESIDUE read while building");
    expect_read(RegStatus, 32'h0000_0800 | status_word(), "STATUS while building");
    table_building = 1'b0;

    // Memory job queued behind a capture in progress
    cap_hold = 1'b1;
    force_capture(1'b1, 1'b0, 0);
    j = base_job(16'hE000);
    j.code_src = CODE_MEMORY;
    stage(j);
    push(err, code);
    check(!err, "push of a memory-code job");
    mem_writes = 0;
    expect_refused(1'b1, RegMemCode, 32'h1, ERR_MEMCODE_USED,
                   "MEMCODE write with a queued memory job");
    expect_refused(1'b0, RegMemCode, '0, ERR_MEMCODE_USED, "MEMCODE read with a queued memory job");
    check(mem_writes == 0, "memory changed by a refused write");
    expect_read(RegResidue, residue_words[0], "RESIDUE with a memory job queued");
    flush_queue(4'd1);
    wr(RegMemCode, 32'h5);

    // Weil job running
    force_capture(1'b0, 1'b1, CapSamples);
    cap_hold = 1'b0;
    front_stop = 1'b1;
    j = base_job(16'hE001);
    j.code_src = CODE_WEIL;
    stage(j);
    push(err, code);
    wait_cycles(30);
    check(dut.job_running, "Weil job not running");
    expect_refused(1'b0, RegResidue + 13'h4, '0, ERR_TABLE_BUSY,
                   "RESIDUE read while a Weil job runs");
    wr(RegMemCode, 32'h7);
    command(CmdAbort);
    front_stop = 1'b0;
    wait_results(1);
    command(CmdPop);
    expect_read(RegResidue + 13'h4, residue_words[1], "RESIDUE after the Weil job");
  endtask

  int unsigned seed = 1;

  task automatic test_back_to_back();
    logic [31:0] data;
    bit err;
    logic [31:0] value[8];
    wr(RegIrqStatus, 32'h7);
    apb_chain = 1'b1;
    for (int unsigned i = 0; i < 8; i++) begin
      value[i] = rnd() & StageMask[17+i];
      apb(1'b1, RegJobTag + 13'(4 * (17 + i)), value[i], 4'hF, data, err);
      check(!err && apb_waits == 0, "back-to-back write");
    end
    apb(1'b1, RegCtrl, CmdPop, 4'hF, data, err);
    check(err, "back-to-back pop on empty");
    for (int unsigned i = 0; i < 8; i++) begin
      apb(1'b0, RegJobTag + 13'(4 * (17 + i)), '0, 4'h0, data, err);
      check(!err && apb_waits == 0 && data == value[i], $sformatf(
            "back-to-back read %0d: 0x%08h", i, data));
    end
    apb(1'b0, RegErrCode, '0, 4'h0, data, err);
    check(data == 32'(ERR_RESULT_EMPTY), "ERR_CODE read right after the refusal");
    apb_chain = 1'b0;
    apb(1'b0, RegIrqStatus, '0, 4'h0, data, err);
    check(data == 32'h4, "IRQ_STATUS after the back-to-back refusal");
    wr(RegIrqStatus, 32'h4);
    for (int unsigned i = 0; i < 8; i++) begin
      wr(RegJobTag + 13'(4 * (17 + i)), 32'h0);
    end
  endtask

  // An abort that completes in the cycle the result is taken leaves the job DONE
  task automatic test_abort_meets_result();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] info;
    logic [31:0] cycles;
    int unsigned aborts_before;
    int unsigned waited = 0;
    set_capture(1'b1, CapSamples);
    res_hold = 1'b1;
    j = base_job(16'hF001);
    stage(j);
    push(err, code);
    check(!err, "push for the abort race");
    while (!(res_pending && res_delay == 0)) begin
      @(negedge clk);
      waited++;
      check(waited < 10_000, "abort race: result never ready");
    end
    aborts_before = aborts;
    @(negedge clk);
    psel     = 1'b1;
    penable  = 1'b0;
    pwrite   = 1'b1;
    paddr    = RegCtrl;
    pwdata   = CmdAbort;
    pstrb    = 4'hF;
    res_hold = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    check(pready === 1'b1 && res_valid && res_ready,
          "abort race: result and abort not in the same cycle");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    wait_results(1);
    wait_cycles(5);
    check(aborts == aborts_before, "abort pulsed after the result was written");
    check(!dut.job_running && dut.result_count == 1, "abort race end state");
    pop_result(info, cycles);
    check(info[18:0] == {3'(STATUS_DONE), 16'hF001}, $sformatf("abort race result 0x%08h", info));
  endtask

  // Capture command prepared in the cycle a waiting job becomes free to start
  task automatic test_capture_meets_start();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] data;
    logic [31:0] info;
    logic [31:0] cycles;
    set_capture(1'b0, 0);
    j = base_job(16'h7000);
    for (int unsigned i = 0; i <= ResultDepth; i++) begin
      stage(j);
      push(err, code);
    end
    wait_results(ResultDepth);
    wait_cycles(20);
    check(dut.queue_count == 1 && !dut.job_running, "capture race: job not waiting");
    wr(RegCapLen, 32'd50);
    cap_hold  = 1'b1;
    apb_chain = 1'b1;
    apb(1'b1, RegCtrl, CmdPop, 4'hF, data, err);
    apb_chain = 1'b0;
    apb(1'b1, RegCtrl, CmdCapture, 4'hF, data, err);
    check(!err, "capture race: capture refused");
    check(cap_busy && !dut.job_running && dut.queue_count == 1,
          "capture race: job started with the capture");
    cap_hold = 1'b0;
    for (int unsigned i = 0; i < ResultDepth; i++) begin
      wait_results(1);
      pop_result(info, cycles);
    end
    check(info[18:16] == STATUS_BAD_WINDOW, "capture race: last job status");
    wr(RegIrqStatus, 32'h7);
  endtask

  // A job leaves the queue in the cycle a flush completes
  task automatic test_flush_meets_start();
    job_desc_t j;
    bit err;
    logic [3:0] code;
    logic [31:0] data;
    logic [31:0] info;
    logic [31:0] cycles;
    cap_hold = 1'b1;
    force_capture(1'b1, 1'b0, 0);
    j = base_job(16'h7100);
    for (int unsigned i = 0; i < 3; i++) begin
      stage(j);
      push(err, code);
    end
    check(dut.queue_count == 3, "flush race: queue");
    @(negedge clk);
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = 1'b1;
    paddr         = RegCtrl;
    pwdata        = CmdFlush;
    pstrb         = 4'hF;
    cap_set_busy  = 1'b0;
    cap_set_valid = 1'b1;
    cap_set_count = CapLenW'(CapSamples);
    cap_set       = 1'b1;
    @(negedge clk);
    cap_set = 1'b0;
    penable = 1'b1;
    check(pready === 1'b1 && dut.load, "flush race: start not in the flush cycle");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    cap_hold = 1'b0;
    expect_read(RegFlushCount, 32'd2, "flush race: FLUSH_COUNT");
    wait_results(1);
    pop_result(info, cycles);
    check(info[18:0] == {3'(STATUS_DONE), 16'h7100}, $sformatf("flush race result 0x%08h", info));
    check(dut.queue_count == 0, "flush race: queue after the job");
    wr(RegIrqStatus, 32'h7);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
      if (rng_state == 0) begin
        rng_state = 1;
      end
    end
    if ($value$plusargs("stall=%d", stall_pct)) begin
      check(stall_pct < 100, "stall percentage");
    end

    $display("reset_access");
    test_reset_access();
    $display("reset_values");
    test_reset_values();
    $display("strobes");
    test_strobes();
    $display("refusals");
    test_refusals();
    $display("push_checks");
    test_push_checks();
    $display("capture_command");
    test_capture_command();
    $display("immediate_results");
    test_immediate_results();
    $display("command_order");
    test_command_order();
    $display("result_fifo_full");
    test_result_fifo_full();
    $display("abort_and_flush");
    test_abort_and_flush();
    $display("windows");
    test_windows();
    $display("back_to_back");
    test_back_to_back();
    $display("abort_meets_result");
    test_abort_meets_result();
    $display("capture_meets_start");
    test_capture_meets_start();
    $display("flush_meets_start");
    test_flush_meets_start();

    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
