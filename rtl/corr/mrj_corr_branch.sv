// One correlator branch: I and Q accumulators that either add the signed
// sample or take the next row's values during a dump.

`include "mrj_assert.svh"

module mrj_corr_branch
  import mrj_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   shift_i,
    input  logic                   negate_i,
    input  logic signed [MixW-1:0] mix_re_i,
    input  logic signed [MixW-1:0] mix_im_i,
    input  logic signed [AccW-1:0] chain_re_i,
    input  logic signed [AccW-1:0] chain_im_i,
    output logic signed [AccW-1:0] acc_re_o,
    output logic signed [AccW-1:0] acc_im_o
);

  logic signed [AccW-1:0] acc_re_d, acc_re_q;
  logic signed [AccW-1:0] acc_im_d, acc_im_q;
  logic signed [AccW-1:0] addend_re;
  logic signed [AccW-1:0] addend_im;
  logic        [AccW-1:0] negate_mask;

  // Conditional negation as invert plus carry-in, so each component needs one adder
  assign negate_mask = {AccW{negate_i}};
  assign addend_re   = AccW'(mix_re_i) ^ negate_mask;
  assign addend_im   = AccW'(mix_im_i) ^ negate_mask;

  always_comb begin
    if (shift_i) begin
      acc_re_d = chain_re_i;
      acc_im_d = chain_im_i;
    end else begin
      acc_re_d = acc_re_q + addend_re + AccW'(negate_i);
      acc_im_d = acc_im_q + addend_im + AccW'(negate_i);
    end
  end

  // Datapath only: a job start flushes the chain, so no reset
  always_ff @(posedge clk_i) begin
    acc_re_q <= acc_re_d;
    acc_im_q <= acc_im_d;
  end

  assign acc_re_o = acc_re_q;
  assign acc_im_o = acc_im_q;

  `MRJ_ASSERT_KNOWN(ShiftKnown, shift_i)

endmodule
