// Control unit inside mrj_top with the real units: capture, jobs, abort bound, code-memory window

module tb_top_smoke;
  import mrj_pkg::*;

  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned MaxApbWaits = 2000;
  localparam int unsigned AbortBound = 256;
  localparam int unsigned CaptureLength = 1024;

  localparam logic [12:0] RegId = 13'h000;
  localparam logic [12:0] RegCtrl = 13'h008;
  localparam logic [12:0] RegStatus = 13'h00C;
  localparam logic [12:0] RegIrqStatus = 13'h010;
  localparam logic [12:0] RegIrqEnable = 13'h014;
  localparam logic [12:0] RegErrCode = 13'h018;
  localparam logic [12:0] RegCapLen = 13'h020;
  localparam logic [12:0] RegCapCount = 13'h028;
  localparam logic [12:0] RegJobTag = 13'h040;
  localparam logic [12:0] RegResInfo = 13'h100;
  localparam logic [12:0] RegResCycles = 13'h108;
  localparam logic [12:0] RegMemCode = 13'h800;
  localparam logic [12:0] RegResidue = 13'h1000;

  localparam logic [31:0] CmdPush = 32'h01;
  localparam logic [31:0] CmdAbort = 32'h02;
  localparam logic [31:0] CmdCapture = 32'h08;
  localparam logic [31:0] CmdPop = 32'h10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sample_valid = 1'b0;
  logic [SampleW-1:0] sample = '0;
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

  always #5 clk = ~clk;

  mrj_top dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .sample_valid_i(sample_valid),
    .sample_i      (sample),
    .psel_i        (psel),
    .penable_i     (penable),
    .pwrite_i      (pwrite),
    .paddr_i       (paddr),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (3'b000),
    .pready_o      (pready),
    .prdata_o      (prdata),
    .pslverr_o     (pslverr),
    .irq_o         (irq)
  );

  int unsigned cycle_count = 0;
  int unsigned rng_state = 32'h2545_F491;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle_count);
    $fatal(1);
  endtask

  task automatic check(input bit cond, input string what);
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

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MaxCycles) begin
      fail("watchdog");
    end
  end

  // Front end: one random sample every four cycles
  int unsigned strobe_phase = 0;

  always @(negedge clk) begin
    strobe_phase = (strobe_phase + 1) % 4;
    sample_valid = (strobe_phase == 0);
    sample = SampleW'(rnd());
  end

  // APB master
  task automatic apb(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    int unsigned waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      waits++;
      if (waits > MaxApbWaits) begin
        fail($sformatf("APB transfer to 0x%03h never completed", addr));
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [12:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, unused, err);
    check(!err, $sformatf("write to 0x%03h refused", addr));
  endtask

  task automatic rd(input logic [12:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, data, err);
    check(!err, $sformatf("read of 0x%03h refused", addr));
  endtask

  // Staging words of a small LFSR job (GPS C/A PRN 1)
  function automatic logic [31:0] stage_word(input int unsigned index, input logic [15:0] tag,
                                             input int unsigned points, input int unsigned repeats);
    case (index)
      0: return 32'(tag);
      1: return 32'h0;  // LFSR, no sub-carrier
      2: return 32'd1023;
      3: return 32'h204;
      4: return 32'h3FF;
      5: return 32'h200;
      6: return 32'h0;
      7: return 32'h3A6;
      8: return 32'h3FF;
      9: return 32'h022;
      10: return 32'h0;
      14: return {6'b0, 2'd0, 1'b0, 7'd4, 3'b0, 13'd32};  // N 16, L 4, M 32
      15: return 32'(repeats);
      16: return 32'd16;
      17: return 32'h0100_0000;
      18: return 32'h0080_0000;
      19: return 32'h4000_0000;
      20: return 32'h0000_0100;
      21: return {17'b0, 7'd8, 1'b0, 7'(points)};
      22: return {1'b0, 15'(2 * NumBranches), 1'b0, 15'd100};
      23: return {19'b0, 5'd2, 4'b0, 4'd3};
      24: return {18'b0, 6'd1, 8'd2};
      25: return {16'h0180, 16'h0400};
      default: return 32'h0;
    endcase
  endfunction

  task automatic stage_and_push(input logic [15:0] tag, input int unsigned points,
                                input int unsigned repeats);
    logic [31:0] unused;
    bit err;
    for (int unsigned i = 0; i < 26; i++) begin
      wr(RegJobTag + 13'(4 * i), stage_word(i, tag, points, repeats));
    end
    apb(1'b1, RegCtrl, CmdPush, unused, err);
    if (err) begin
      rd(RegErrCode, unused);
      fail($sformatf("push refused with code %0d", unused));
    end
  endtask

  // Wait for IRQ_STATUS.RESULT through irq_o and return the cycles it took
  task automatic wait_result(input int unsigned limit, output int unsigned waited);
    // irq_o follows IRQ_STATUS one cycle late, so a bit cleared just before
    // is still seen for a cycle
    repeat (2) @(negedge clk);
    waited = 2;
    while (irq !== 1'b1) begin
      @(negedge clk);
      waited++;
      check(waited < limit, "no result");
    end
  endtask

  task automatic take_result(output logic [31:0] info, output logic [31:0] cycles);
    rd(RegResInfo, info);
    rd(RegResCycles, cycles);
    wr(RegCtrl, CmdPop);
    wr(RegIrqStatus, 32'h1);
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] info;
    logic [31:0] cycles;
    int unsigned waited;
    bit err;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    rd(RegId, data);
    check(data == 32'h4D52_4A31, "ID");

    // Capture
    wr(RegIrqEnable, 32'h3);
    wr(RegCapLen, CaptureLength);
    wr(RegCtrl, CmdCapture);
    waited = 0;
    while (irq !== 1'b1) begin
      @(negedge clk);
      waited++;
      check(waited < 8 * CaptureLength, "capture never finished");
    end
    rd(RegStatus, data);
    check(data[10] && !data[9], "capture not valid");
    rd(RegCapCount, data);
    check(data == CaptureLength, "CAP_COUNT");
    wr(RegIrqStatus, 32'h2);

    // Code-memory window through codegen
    wr(RegMemCode + 13'h40, 32'hCAFE_F00D);
    rd(RegMemCode + 13'h40, data);
    check(data == 32'hCAFE_F00D, "MEMCODE read-back through codegen");
    apb(1'b0, RegResidue, '0, data, err);
    check(!err, "RESIDUE read refused in an idle engine");

    // A short job runs to its result
    stage_and_push(16'h5A01, 2, 2);
    wait_result(200_000, waited);
    take_result(info, cycles);
    check(info[31] && info[18:16] == STATUS_DONE && info[15:0] == 16'h5A01, $sformatf(
          "first job result 0x%08h", info));
    check(cycles > 0 && cycles < 200_000, $sformatf("first job cycles %0d", cycles));
    $display("first job: RES_INFO 0x%08h, %0d cycles", info, cycles);

    // Abort a longer job, the job behind it must still complete
    stage_and_push(16'h5A02, 8, 4);
    stage_and_push(16'h5A03, 1, 1);
    repeat (400) @(negedge clk);
    rd(RegStatus, data);
    check(data[8], "second job not running");
    wr(RegCtrl, CmdAbort);
    wait_result(AbortBound + 10, waited);
    check(waited - 2 <= AbortBound, $sformatf("abort took %0d cycles", waited - 2));
    take_result(info, cycles);
    check(info[18:16] == STATUS_ABORTED && info[15:0] == 16'h5A02, $sformatf(
          "aborted result 0x%08h", info));
    wait_result(200_000, waited);
    take_result(info, cycles);
    check(info[18:16] == STATUS_DONE && info[15:0] == 16'h5A03, $sformatf(
          "job after abort 0x%08h", info));

    // A window past the capture ends at once
    wr(RegJobTag + 13'h40, 32'd1000);
    wr(RegJobTag, 32'h5A04);
    wr(RegCtrl, CmdPush);
    wait_result(1000, waited);
    take_result(info, cycles);
    check(info[18:16] == STATUS_BAD_WINDOW && info[15:0] == 16'h5A04, $sformatf(
          "bad window 0x%08h", info));

    $display("TEST PASSED");
    $finish;
  end

endmodule
