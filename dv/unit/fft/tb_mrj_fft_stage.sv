// Testbench of one mrj_fft_stage on full-range 16-bit points, which reach the
// saturation that the 8-bit FFT input never does

`ifndef STAGE_DELAY
`define STAGE_DELAY 4
`endif

module tb_mrj_fft_stage;
  import mrj_pkg::*;

  localparam int unsigned Delay = `STAGE_DELAY;
  localparam int unsigned MemDepth = 1 << 14;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned MaxCycles = 200_000;

  logic clk_i;
  logic rst_ni;
  logic tick;
  logic clear;
  logic in_valid;
  logic [FftPosW-1:0] in_tag;
  logic signed [FftW-1:0] in_re, in_im;
  logic out_valid;
  logic [FftPosW-1:0] out_tag;
  logic signed [FftW-1:0] out_re, out_im;
  logic out_sat;

  logic [31:0] inputs[MemDepth];
  logic [31:0] expected[MemDepth];
  logic expected_sat[MemDepth];
  logic [31:0] count[1];

  string cases;
  int unsigned seed;
  int unsigned num_points;
  int unsigned sent;
  int unsigned checked;
  int unsigned saturated;
  int unsigned cycle;

  mrj_fft_stage #(
      .Delay   (Delay),
      .ZeroLsbs(0)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tick),
      .clear_i    (clear),
      .used_i     (1'b1),
      .in_valid_i (in_valid),
      .in_tag_i   (in_tag),
      .in_re_i    (in_re),
      .in_im_i    (in_im),
      .out_valid_o(out_valid),
      .out_tag_o  (out_tag),
      .out_re_o   (out_re),
      .out_im_o   (out_im),
      .sat_o      (out_sat)
  );

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = !clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      fail("cycle limit reached");
    end
  end

  // Each tick takes the outputs held since the last one
  task automatic check_output();
    logic [31:0] want;
    if (!out_valid) begin
      return;
    end
    want = expected[checked];
    if (checked >= num_points) begin
      fail($sformatf("extra output %0d: %0d %0d", checked, out_re, out_im));
    end
    if ({out_re, out_im} !== want || out_tag !== FftPosW'(checked)) begin
      fail($sformatf(
           "output %0d: got re %0d im %0d tag %0d, expected re %0d im %0d tag %0d",
           checked,
           out_re,
           out_im,
           out_tag,
           $signed(
               want[31:16]
           ),
           $signed(
               want[15:0]
           ),
           FftPosW'(checked)
           ));
    end
    if (out_sat !== expected_sat[checked]) begin
      fail($sformatf("output %0d: saturation flag %b, expected %b", checked, out_sat,
                     expected_sat[checked]));
    end
    if (out_sat) begin
      saturated++;
    end
    checked++;
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", cases)) begin
      fail("no +cases=DIR");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    count[0] = '0;
    $readmemh({cases, "/stage_count.hex"}, count);
    $readmemh({cases, "/stage_in.hex"}, inputs);
    $readmemh({cases, "/stage_exp.hex"}, expected);
    $readmemh({cases, "/stage_sat.hex"}, expected_sat);
    num_points = count[0];
    if (num_points == 0 || num_points > MemDepth || num_points % (2 * Delay) != 0) begin
      fail($sformatf("stage case has %0d points", num_points));
    end

    cycle = 0;
    sent = 0;
    checked = 0;
    saturated = 0;
    tick = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_re = '0;
    in_im = '0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    clear  = 1'b1;
    @(negedge clk_i);
    clear = 1'b0;

    // Points with random pauses, then empty ticks until the last block is out
    while (sent < num_points + 2 * Delay + 8) begin
      tick = $urandom_range(99) < 60;
      in_valid = sent < num_points;
      in_tag = FftPosW'(sent);
      in_re = in_valid ? inputs[sent][31:16] : '0;
      in_im = in_valid ? inputs[sent][15:0] : '0;
      #1;
      if (tick) begin
        check_output();
        sent++;
      end
      @(negedge clk_i);
    end
    tick = 1'b0;

    if (checked != num_points) begin
      fail($sformatf("%0d of %0d outputs came", checked, num_points));
    end
    $display("Delay %0d: %0d outputs checked bit-exact, %0d flagged saturated", Delay, checked,
             saturated);
    $display("TEST PASSED");
    $finish;
  end

endmodule
