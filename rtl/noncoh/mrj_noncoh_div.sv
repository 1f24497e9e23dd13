// Serial restoring divider for the noise mean, one numerator bit a cycle.
// Quotient bits shifted out above the result width saturate the result.

`include "mrj_assert.svh"

module mrj_noncoh_div #(
    parameter  int unsigned NumW   = 56,
    parameter  int unsigned DenW   = 32,
    localparam int unsigned CountW = $clog2(NumW + 1)
) (
    input  logic            clk_i,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the reset in the assertions' disable condition as a synchronous use.
    input  logic            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic            clear_i,
    input  logic            start_i,
    input  logic [NumW-1:0] numerator_i,
    input  logic [DenW-1:0] denominator_i,
    output logic            busy_o,
    output logic [DenW-1:0] quotient_o
);

  logic [CountW-1:0] count_q;
  logic              busy_q;
  logic [  NumW-1:0] dividend_q;
  logic [  DenW-1:0] divisor_q;
  logic [  DenW-1:0] remainder_q;
  logic [  DenW-1:0] quotient_q;
  logic              overflow_q;

  logic [    DenW:0] trial;
  logic [    DenW:0] difference;
  logic              take;

  assign trial      = {remainder_q, dividend_q[NumW-1]};
  assign difference = trial - {1'b0, divisor_q};
  assign take       = !difference[DenW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      count_q     <= '0;
      dividend_q  <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
      overflow_q  <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
    end else if (start_i) begin
      busy_q      <= 1'b1;
      count_q     <= CountW'(NumW);
      dividend_q  <= numerator_i;
      divisor_q   <= denominator_i;
      remainder_q <= '0;
      quotient_q  <= '0;
      overflow_q  <= 1'b0;
    end else if (busy_q) begin
      remainder_q <= take ? difference[DenW-1:0] : trial[DenW-1:0];
      dividend_q  <= {dividend_q[NumW-2:0], 1'b0};
      quotient_q  <= {quotient_q[DenW-2:0], take};
      overflow_q  <= overflow_q || quotient_q[DenW-1];
      count_q     <= count_q - 1'b1;
      busy_q      <= count_q != CountW'(1);
    end
  end

  assign busy_o     = busy_q;
  assign quotient_o = (divisor_q == '0) ? '0 : (overflow_q ? '1 : quotient_q);

  `MRJ_ASSERT(NoStartWhileBusy, start_i |-> !busy_q)
  `MRJ_STATIC_ASSERT(NumeratorWider, NumW > DenW)

endmodule
