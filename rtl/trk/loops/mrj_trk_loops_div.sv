// Serial signed ratio of the loops, one quotient bit a clock

`include "mrj_assert.svh"

module mrj_trk_loops_div
  import mrj_trk_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic                    negative_i,
    input  logic        [ DivW-1:0] numerator_i,
    input  logic        [ DivW-1:0] denominator_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic signed [DiscW-1:0] quotient_o
);

  localparam int unsigned CountW = $clog2(QuotientW + 1);

  logic [CountW-1:0] count_q;
  logic busy_q;
  logic done_q;
  logic negative_q;
  logic [DivW:0] remainder_q;
  logic [DivW-1:0] divisor_q;
  logic [QuotientW-1:0] quotient_q;

  logic [DivW+1:0] difference;
  logic take;

  assign difference = {1'b0, remainder_q} - {2'b00, divisor_q};
  assign take = !difference[DivW+1];

  // The numerator is never above the denominator, so the first bit is the
  // weight 2^15 and sixteen bits hold every quotient
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= '0;
      negative_q <= 1'b0;
      remainder_q <= '0;
      divisor_q <= '0;
      quotient_q <= '0;
    end else begin
      done_q <= busy_q && (count_q == CountW'(1));
      if (start_i) begin
        busy_q <= 1'b1;
        count_q <= CountW'(QuotientW);
        negative_q <= negative_i;
        remainder_q <= {1'b0, numerator_i};
        divisor_q <= denominator_i;
        quotient_q <= '0;
      end else if (busy_q) begin
        remainder_q <= {(take ? difference[DivW-1:0] : remainder_q[DivW-1:0]), 1'b0};
        quotient_q <= {quotient_q[QuotientW-2:0], take};
        count_q <= count_q - 1'b1;
        busy_q <= count_q != CountW'(1);
      end
    end
  end

  always_comb begin
    quotient_o = DiscW'(quotient_q);
    if (divisor_q == '0) begin
      quotient_o = '0;
    end else if (negative_q) begin
      quotient_o = -DiscW'(quotient_q);
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;

  `MRJ_ASSERT(DivNoStartWhileBusy, start_i |-> !busy_q)
  `MRJ_ASSERT(DivNumeratorInRange, start_i |-> numerator_i <= denominator_i)
  `MRJ_ASSERT(DivRemainderBelowTwice, busy_q |-> remainder_q < {divisor_q, 1'b0} || divisor_q == '0)

endmodule
