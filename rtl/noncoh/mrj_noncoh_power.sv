// Power of the two FFT outputs of a RAM word, scaled to the job's fixed point.
// Squares, rounded sum and shift with clamp take one stage each, and a tag of the
// caller's type travels with the word. The tag is also shown two cycles after the
// input so that the caller can read the RAM ahead of the sum.

`include "mrj_assert.svh"

module mrj_noncoh_power
  import mrj_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the reset in the assertions' disable condition as a synchronous use.
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                      flush_i,
    input  logic        [        4:0] nc_shift_i,
    input  logic                      valid_i,
    input  tag_t                      tag_i,
    input  logic signed [   FftW-1:0] re_i         [2],
    input  logic signed [   FftW-1:0] im_i         [2],
    input  logic        [FftExpW-1:0] exp_i,
    output logic                      early_valid_o,
    output tag_t                      early_tag_o,
    output logic                      valid_o,
    output tag_t                      tag_o,
    output logic        [  CellW-1:0] power_o      [2],
    output logic        [        1:0] clamp_o,
    output logic                      busy_o
);

  localparam int unsigned ShiftW = 6;
  localparam int unsigned SquareW = 2 * FftW - 1;
  localparam int unsigned PowerW = 2 * FftW + 1;

  // Stage 1: inputs
  logic                      in_valid_q;
  tag_t                      in_tag_q;
  logic signed [   FftW-1:0] in_re_q    [2];
  logic signed [   FftW-1:0] in_im_q    [2];
  logic        [FftExpW-1:0] in_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_tag_q <= tag_i;
      in_re_q  <= re_i;
      in_im_q  <= im_i;
      in_exp_q <= exp_i;
    end
  end

  // Stage 2: squares
  logic                      square_valid_q;
  tag_t                      square_tag_q;
  logic        [SquareW-1:0] square_re_q    [2];
  logic        [SquareW-1:0] square_im_q    [2];
  logic        [ ShiftW-1:0] shift_q;
  logic        [ PowerW-1:0] round_q;
  logic signed [ 2*FftW-1:0] product_re     [2];
  logic signed [ 2*FftW-1:0] product_im     [2];
  logic        [ ShiftW-1:0] shift;
  logic        [ PowerW-1:0] round_bit;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      product_re[h] = in_re_q[h] * in_re_q[h];
      product_im[h] = in_im_q[h] * in_im_q[h];
    end
  end

  // Rounding constant, half of the last bit that the shift keeps
  always_comb begin
    shift     = {2'b0, in_exp_q, 1'b0} + {1'b0, nc_shift_i};
    round_bit = '0;
    if (shift != '0 && shift <= ShiftW'(PowerW)) begin
      round_bit[shift-1'b1] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= in_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      square_tag_q <= in_tag_q;
      shift_q      <= shift;
      round_q      <= round_bit;
      for (int h = 0; h < 2; h++) begin
        square_re_q[h] <= product_re[h][SquareW-1:0];
        square_im_q[h] <= product_im[h][SquareW-1:0];
      end
    end
  end

  // Stage 3: sum with the rounding constant
  logic              sum_valid_q;
  tag_t              sum_tag_q;
  logic [PowerW-1:0] sum_q       [2];
  logic [ShiftW-1:0] sum_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= square_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      sum_tag_q   <= square_tag_q;
      sum_shift_q <= shift_q;
      for (int h = 0; h < 2; h++) begin
        sum_q[h] <= PowerW'(square_re_q[h]) + PowerW'(square_im_q[h]) + round_q;
      end
    end
  end

  // Stage 4: shift and clamp to a cell
  logic              out_valid_q;
  tag_t              out_tag_q;
  logic [ CellW-1:0] out_power_q [2];
  logic [       1:0] out_clamp_q;
  logic [PowerW-1:0] shifted     [2];

  // A shift of PowerW or more leaves nothing, because the sum is below 2^PowerW
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      shifted[h] = (sum_shift_q >= ShiftW'(PowerW)) ? '0 : sum_q[h] >> sum_shift_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= sum_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      out_tag_q <= sum_tag_q;
      for (int h = 0; h < 2; h++) begin
        out_clamp_q[h] <= |shifted[h][PowerW-1:CellW];
        out_power_q[h] <= (|shifted[h][PowerW-1:CellW]) ? '1 : shifted[h][CellW-1:0];
      end
    end
  end

  assign early_valid_o = square_valid_q;
  assign early_tag_o   = square_tag_q;
  assign valid_o       = out_valid_q;
  assign tag_o         = out_tag_q;
  assign power_o       = out_power_q;
  assign clamp_o       = out_clamp_q;
  assign busy_o        = in_valid_q || square_valid_q || sum_valid_q || out_valid_q;

  `MRJ_ASSERT_KNOWN(ValidKnown, valid_o)
  `MRJ_ASSERT(ShiftInRange, square_valid_q |-> shift_q <= ShiftW'(45))

endmodule
