// Serial remainder of an epoch difference, one dividend bit a cycle

`include "mrj_assert.svh"

module mrj_trk_sync_mod
  import mrj_trk_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic [ EpochW-1:0] dividend_i,
    input  logic [SecLenW-1:0] modulus_i,
    output logic               busy_o,
    output logic               done_o,
    output logic [SecLenW-1:0] remainder_o
);

  localparam int unsigned CountW = $clog2(EpochW + 1);

  logic [ CountW-1:0] count_d;
  logic [ CountW-1:0] count_q;
  logic               done_d;
  logic               done_q;
  logic [ EpochW-1:0] dividend_d;
  logic [ EpochW-1:0] dividend_q;
  logic [SecLenW-1:0] modulus_q;
  logic [SecLenW-1:0] remainder_d;
  logic [SecLenW-1:0] remainder_q;
  logic [  SecLenW:0] trial;
  logic [SecLenW-1:0] reduced;

  // One restoring step
  assign trial = {remainder_q, dividend_q[EpochW-1]};
  assign reduced = (trial >= {1'b0, modulus_q}) ? SecLenW'(trial - {1'b0, modulus_q})
                                                : SecLenW'(trial);

  always_comb begin
    count_d     = count_q;
    dividend_d  = dividend_q;
    remainder_d = remainder_q;
    done_d      = 1'b0;

    if (start_i) begin
      count_d     = CountW'(EpochW);
      dividend_d  = dividend_i;
      remainder_d = '0;
    end else if (count_q != '0) begin
      count_d     = count_q - 1'b1;
      dividend_d  = {dividend_q[EpochW-2:0], 1'b0};
      remainder_d = reduced;
      done_d      = (count_q == CountW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      done_q  <= done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    dividend_q  <= dividend_d;
    remainder_q <= remainder_d;
    if (start_i) begin
      modulus_q <= modulus_i;
    end
  end

  assign busy_o      = (count_q != '0);
  assign done_o      = done_q;
  assign remainder_o = remainder_q;

  `MRJ_ASSERT_KNOWN(StartKnown, start_i)
  `MRJ_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `MRJ_ASSERT(ModulusNonZero, start_i |-> modulus_i != '0)
  `MRJ_ASSERT(RemainderBelowModulus, done_o |-> remainder_o < modulus_q)

endmodule
