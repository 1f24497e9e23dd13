// Reset from unknown state: the netlist powers up with every flop and RAM word
// unknown, runs a few cycles before rst_ni falls, and must leave reset with
// pready_o, pslverr_o and irq_o known and the first reads returning reset values.

module tb_gates_reset;
  import mrj_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned PowerUpCycles = 8;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned WaitLimit = 16;
  localparam int unsigned IdleCycles = 200;
  localparam logic [31:0] IdValue = 32'h4D52_4A31;
  localparam int unsigned BufferLog2 = $clog2(CapSamples);
  localparam logic [31:0] BuildValue = {8'(BufferLog2), 8'(MaxSegs), 16'(NumBranches)};
  localparam logic [ApbAddrW-1:0] UnmappedAddress = 13'h034;
  localparam logic [31:0] ErrUnmapped = 32'd6;
  localparam logic [31:0] IrqError = 32'h4;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic sample_valid_i = 1'b0;
  logic [SampleW-1:0] sample_i = '0;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [ApbAddrW-1:0] paddr_i = '0;
  logic [ApbDataW-1:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic pready_o;
  logic [ApbDataW-1:0] prdata_o;
  logic pslverr_o;
  logic irq_o;

  mrj_top dut (
      .clk_i,
      .rst_ni,
      .sample_valid_i,
      .sample_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .irq_o
  );

  always #(HalfPeriod) clk_i = ~clk_i;

  int unsigned errors = 0;
  int unsigned reads = 0;

  function automatic void error(input string text);
    $display("%0t: %s", $time, text);
    errors++;
  endfunction

  // Control outputs known in every cycle once the internal reset has released
  logic checking = 1'b0;

  always @(posedge clk_i) begin
    if (checking && $isunknown({pready_o, pslverr_o, irq_o})) begin
      error($sformatf("pready_o %b, pslverr_o %b, irq_o %b", pready_o, pslverr_o, irq_o));
    end
  end

  // APB read, setup phase on the falling edge after the call
  task automatic apb_read(input logic [ApbAddrW-1:0] address, input logic [31:0] expected,
                          input logic expect_error);
    int unsigned waited = 0;

    @(negedge clk_i);
    psel_i <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i <= 1'b0;
    paddr_i <= address;
    pstrb_i <= '0;
    @(negedge clk_i);
    penable_i <= 1'b1;
    forever begin
      @(posedge clk_i);
      if (pready_o === 1'b1) begin
        break;
      end
      if (pready_o !== 1'b0) begin
        error($sformatf("read 0x%03h: pready_o %b", address, pready_o));
      end
      waited++;
      if (waited > WaitLimit) begin
        error($sformatf("read 0x%03h: no pready_o in %0d cycles", address, WaitLimit));
        break;
      end
    end
    if ($isunknown(prdata_o) || prdata_o !== expected) begin
      error($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", address, prdata_o, expected));
    end
    if (pslverr_o !== expect_error) begin
      error($sformatf("read 0x%03h: pslverr_o %b, expected %b", address, pslverr_o, expect_error));
    end
    $display("%0t: read 0x%03h = 0x%08h, pslverr_o %b, %0d wait states", $time, address, prdata_o,
             pslverr_o, waited);
    reads++;
    @(negedge clk_i);
    psel_i <= 1'b0;
    penable_i <= 1'b0;
  endtask

  initial begin
    int unsigned unknown_before;

    unknown_before = 0;

    // Power-up with rst_ni high, so every flop and RAM word is still unknown
    repeat (PowerUpCycles) begin
      @(posedge clk_i);
      if ($isunknown({pready_o, prdata_o, pslverr_o, irq_o})) begin
        unknown_before++;
      end
    end
    $display("%0t: %0d of %0d power-up cycles with an unknown output", $time, unknown_before,
             PowerUpCycles);
    if (unknown_before == 0) begin
      error("every output known before reset, so the netlist did not start from unknown values");
    end

    // Reset
    @(negedge clk_i);
    rst_ni <= 1'b0;
    repeat (ResetCycles) begin
      @(posedge clk_i);
      if (pready_o !== 1'b0 || irq_o !== 1'b0) begin
        error($sformatf("in reset: pready_o %b, irq_o %b", pready_o, irq_o));
      end
    end

    // The first read starts together with the release and waits for the internal reset
    @(negedge clk_i);
    rst_ni <= 1'b1;
    psel_i <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i <= 1'b0;
    paddr_i <= '0;
    @(negedge clk_i);
    penable_i <= 1'b1;
    fork
      begin
        @(posedge clk_i);
        @(posedge clk_i);
        checking = 1'b1;
      end
    join_none
    begin
      int unsigned waited;

      waited = 0;
      forever begin
        @(posedge clk_i);
        if (pready_o === 1'b1) begin
          break;
        end
        if (pready_o !== 1'b0) begin
          error($sformatf("first read: pready_o %b", pready_o));
        end
        waited++;
        if (waited > WaitLimit) begin
          error("first read: no pready_o");
          break;
        end
      end
      if ($isunknown(prdata_o) || prdata_o !== IdValue || pslverr_o !== 1'b0) begin
        error($sformatf("first read: prdata_o 0x%08h, pslverr_o %b", prdata_o, pslverr_o));
      end
      $display("%0t: first read ID = 0x%08h, pslverr_o %b, %0d wait states", $time, prdata_o,
               pslverr_o, waited);
      reads++;
      @(negedge clk_i);
      psel_i <= 1'b0;
      penable_i <= 1'b0;
    end

    // Reset values of the control registers
    apb_read(13'h004, BuildValue, 1'b0);
    apb_read(13'h008, '0, 1'b0);
    apb_read(13'h00C, '0, 1'b0);
    apb_read(13'h010, '0, 1'b0);
    apb_read(13'h014, '0, 1'b0);
    apb_read(13'h018, '0, 1'b0);
    apb_read(13'h01C, '0, 1'b0);
    apb_read(13'h028, '0, 1'b0);
    apb_read(13'h02C, '0, 1'b0);

    // A refused access sets the error code and its status bit
    apb_read(UnmappedAddress, '0, 1'b1);
    apb_read(13'h018, ErrUnmapped, 1'b0);
    apb_read(13'h010, IrqError, 1'b0);

    repeat (IdleCycles) begin
      @(posedge clk_i);
    end
    if (irq_o !== 1'b0) begin
      error($sformatf("irq_o %b with no interrupt enabled", irq_o));
    end

    $display("%0d reads, %0d errors", reads, errors);
    if (errors == 0 && checking) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "reset from unknown state");
    end
    $finish;
  end

endmodule
