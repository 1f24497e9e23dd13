// Coherent requantizer for one accumulator component: rounding arithmetic
// shift by the job's coherent shift, then symmetric clamp to 8 bits.

`include "mrj_assert.svh"

module mrj_corr_requant
  import mrj_pkg::*;
(
    input  logic signed [AccW-1:0] acc_i,
    input  logic        [     3:0] shift_i,
    output logic signed [CohW-1:0] coh_o
);

  localparam int unsigned SumW = AccW + 1;
  localparam logic signed [SumW-1:0] CohMax = SumW'(2 ** (CohW - 1) - 1);

  logic signed [SumW-1:0] round;
  logic signed [SumW-1:0] sum;
  logic signed [SumW-1:0] scaled;

  assign round = (shift_i == '0) ? '0 : SumW'(1) << (shift_i - 4'd1);
  assign sum = SumW'(acc_i) + round;
  assign scaled = sum >>> shift_i;

  always_comb begin
    if (scaled > CohMax) begin
      coh_o = CohW'(CohMax);
    end else if (scaled < -CohMax) begin
      coh_o = CohW'(-CohMax);
    end else begin
      coh_o = CohW'(scaled);
    end
  end

endmodule
