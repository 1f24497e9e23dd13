// Branch array in eight lanes. Branch j sits in lane j mod 8 and row j div 8,
// row 0 faces the banks, and a shift moves every row one step toward row 0
// while zeros enter at the far row.

`include "mrj_assert.svh"

module mrj_corr_array
  import mrj_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    shift_i,
    input  logic        [NumBranches-1:0]           replica_i,
    input  logic signed [       MixW-1:0]           mix_re_i,
    input  logic signed [       MixW-1:0]           mix_im_i,
    output logic        [   NumLanes-1:0][AccW-1:0] row0_re_o,
    output logic        [   NumLanes-1:0][AccW-1:0] row0_im_o
);

  logic [NumBranches-1:0][AccW-1:0] acc_re;
  logic [NumBranches-1:0][AccW-1:0] acc_im;
  logic [NumBranches-1:0][AccW-1:0] chain_re;
  logic [NumBranches-1:0][AccW-1:0] chain_im;

  for (genvar j = 0; j < NumBranches; j++) begin : g_branch
    // Chain input from the next row, zero beyond the far row
    if (j + NumLanes < NumBranches) begin : g_inner
      assign chain_re[j] = acc_re[j+NumLanes];
      assign chain_im[j] = acc_im[j+NumLanes];
    end else begin : g_far
      assign chain_re[j] = '0;
      assign chain_im[j] = '0;
    end

    mrj_corr_branch u_branch (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .shift_i   (shift_i),
        .negate_i  (replica_i[j]),
        .mix_re_i  (mix_re_i),
        .mix_im_i  (mix_im_i),
        .chain_re_i(chain_re[j]),
        .chain_im_i(chain_im[j]),
        .acc_re_o  (acc_re[j]),
        .acc_im_o  (acc_im[j])
    );
  end

  assign row0_re_o = acc_re[NumLanes-1:0];
  assign row0_im_o = acc_im[NumLanes-1:0];

  `MRJ_STATIC_ASSERT(WholeRows, NumBranches % NumLanes == 0)

endmodule
