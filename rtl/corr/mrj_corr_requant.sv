// Coherent requantizer for one accumulator component: rounding arithmetic
// shift by the job's coherent shift, then symmetric clamp to 8 bits, with a flag
// for a clamped value. The rounding constant 1 << (shift - 1), or zero for no
// shift, comes in registered.

`include "mrj_assert.svh"

module mrj_corr_requant
  import mrj_pkg::*;
(
    input  logic signed [AccW-1:0] acc_i,
    input  logic        [     3:0] shift_i,
    input  logic signed [  AccW:0] round_i,
    output logic signed [CohW-1:0] coh_o,
    output logic                   clamp_o
);

  localparam int unsigned SumW = AccW + 1;
  localparam logic signed [SumW-1:0] CohMax = SumW'(2 ** (CohW - 1) - 1);

  logic signed [SumW-1:0] sum;
  logic signed [SumW-1:0] scaled;

  assign sum = SumW'(acc_i) + round_i;
  assign scaled = sum >>> shift_i;
  assign clamp_o = (scaled > CohMax) || (scaled < -CohMax);

  always_comb begin
    if (scaled > CohMax) begin
      coh_o = CohW'(CohMax);
    end else if (scaled < -CohMax) begin
      coh_o = CohW'(-CohMax);
    end else begin
      coh_o = CohW'(scaled);
    end
  end

  `MRJ_STATIC_ASSERT(RoundWidth, $bits(round_i) == SumW)

  // No clock reaches this block, so these checks are deferred immediate
  // assertions that skip unknown inputs, as before the first reset.
  `MRJ_ASSERT_FINAL(RoundMatchesShift, $isunknown(shift_i)
                    || round_i == ((shift_i == '0) ? '0 : SumW'(1) <<< (shift_i - 4'd1)))
  `MRJ_ASSERT_FINAL(CohKnown, $isunknown({acc_i, shift_i, round_i}) || !$isunknown(coh_o))
  `MRJ_ASSERT_FINAL(CohSymmetric, $isunknown(coh_o) || coh_o >= -CohW'(CohMax))

endmodule
