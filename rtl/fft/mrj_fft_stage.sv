// One radix-2 decimation-in-frequency stage with a single delay-feedback line.
// The position tag of the incoming point picks the phase: in the first half of
// a block the point enters the line while the line emits the stored difference
// of the previous block, in the second half the line head and the point form
// the butterfly. Both results share one twiddle multiplier, which takes three
// registers: operands, partial products, and the rounded result, which is
// saturated on its way out. sat_o flags a valid output that was saturated.

`include "mrj_assert.svh"

module mrj_fft_stage
  import mrj_pkg::*;
#(
    parameter int unsigned Delay    = 32,
    parameter int unsigned ZeroLsbs = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tick_i,
    input  logic                      clear_i,
    input  logic                      used_i,
    input  logic                      in_valid_i,
    input  logic        [FftPosW-1:0] in_tag_i,
    input  logic signed [   FftW-1:0] in_re_i,
    input  logic signed [   FftW-1:0] in_im_i,
    output logic                      out_valid_o,
    output logic        [FftPosW-1:0] out_tag_o,
    output logic signed [   FftW-1:0] out_re_o,
    output logic signed [   FftW-1:0] out_im_o,
    output logic                      sat_o
);

  localparam int unsigned DelayW = $clog2(Delay);
  localparam int unsigned TwiddleW = 12;
  localparam int unsigned TwiddleIndexW = 5;
  localparam int unsigned TwiddleShift = TwiddleIndexW - DelayW;
  localparam int unsigned WideW = FftW + 1;
  localparam int unsigned LineW = WideW - ZeroLsbs;
  localparam int unsigned WeightLowW = 6;
  localparam int unsigned WeightHighW = TwiddleW - WeightLowW;
  localparam int unsigned HighW = WideW + WeightHighW;
  localparam int unsigned LowW = WideW + WeightLowW + 1;
  localparam int unsigned ProdW = WideW + TwiddleW + 1;
  localparam int unsigned ProductShift = 11;
  localparam logic signed [TwiddleW-1:0] TwiddleOne = TwiddleW'(1024);
  localparam logic signed [ProdW-1:0] RoundBias = ProdW'(1) <<< (ProductShift - 1);
  localparam int unsigned RoundW = ProdW - ProductShift;
  localparam logic signed [RoundW-1:0] OutMax = RoundW'((1 << (FftW - 1)) - 1);
  localparam logic signed [RoundW-1:0] OutMin = -RoundW'(1 << (FftW - 1));

  typedef struct packed {
    logic signed [WideW-1:0] re;
    logic signed [WideW-1:0] im;
  } wide_t;

  typedef struct packed {
    logic signed [LineW-1:0] re;
    logic signed [LineW-1:0] im;
  } line_t;

  logic advance;
  logic butterfly;

  logic [Delay-1:0] line_valid_d, line_valid_q;
  line_t line_d[Delay];
  line_t line_q[Delay];

  wide_t point;
  wide_t head;
  wide_t sum;
  wide_t difference;
  wide_t tail;
  logic tail_valid;

  logic [TwiddleIndexW-1:0] twiddle_index;
  logic signed [TwiddleW-1:0] twiddle_re, twiddle_im;

  logic op_valid_d, op_valid_q;
  logic [FftPosW-1:0] op_tag_d, op_tag_q;
  wide_t op_d, op_q;
  logic signed [TwiddleW-1:0] weight_re_d, weight_re_q;
  logic signed [TwiddleW-1:0] weight_im_d, weight_im_q;

  logic signed [WeightHighW-1:0] weight_re_high, weight_im_high;
  logic signed [WeightLowW:0] weight_re_low, weight_im_low;

  logic part_valid_q;
  logic [FftPosW-1:0] part_tag_q;
  logic signed [HighW-1:0] rr_high_q, ii_high_q, ri_high_q, ir_high_q;
  logic signed [LowW-1:0] rr_low_q, ii_low_q, ri_low_q, ir_low_q;
  logic signed [ProdW-1:0] sum_re, sum_im;
  logic unused_sum_low;

  logic result_valid_q;
  logic [FftPosW-1:0] result_tag_q;
  logic signed [RoundW-1:0] result_re_q, result_im_q;

  `MRJ_STATIC_ASSERT(g_delay_power_of_two, Delay >= 1 && Delay <= 32 && (Delay & (Delay - 1)) == 0)

  assign advance = tick_i && used_i;

  // Rounded away below the result
  assign unused_sum_low = ^{sum_re[ProductShift-1:0], sum_im[ProductShift-1:0]};

  // Phase and butterfly
  assign butterfly = in_tag_i[DelayW];
  assign point.re = WideW'(in_re_i);
  assign point.im = WideW'(in_im_i);
  assign head.re = WideW'(line_q[0].re) <<< ZeroLsbs;
  assign head.im = WideW'(line_q[0].im) <<< ZeroLsbs;
  assign sum.re = head.re + point.re;
  assign sum.im = head.im + point.im;
  assign difference.re = head.re - point.re;
  assign difference.im = head.im - point.im;

  assign twiddle_index = TwiddleIndexW'((in_tag_i & FftPosW'(Delay - 1)) << TwiddleShift);

  mrj_fft_twiddle u_twiddle (
      .index_i(twiddle_index),
      .re_o   (twiddle_re),
      .im_o   (twiddle_im)
  );

  // The upper output goes through the multiplier with a weight of one, which
  // rounds it exactly as (u + 1) >>> 1 and keeps one path for both outputs.
  always_comb begin
    if (butterfly) begin
      tail = difference;
      tail_valid = line_valid_q[0] && in_valid_i;
      op_valid_d = line_valid_q[0] && in_valid_i;
      op_d = sum;
      weight_re_d = TwiddleOne;
      weight_im_d = '0;
    end else begin
      tail = point;
      tail_valid = in_valid_i;
      op_valid_d = line_valid_q[0];
      op_d = head;
      weight_re_d = twiddle_re;
      weight_im_d = twiddle_im;
    end
    op_tag_d = in_tag_i - FftPosW'(Delay);
  end

  // Delay line
  always_comb begin
    line_valid_d = Delay'({tail_valid, line_valid_q} >> 1);
    for (int unsigned k = 0; k + 1 < Delay; k++) begin
      line_d[k] = line_q[k+1];
    end
    line_d[Delay-1].re = tail.re[WideW-1:ZeroLsbs];
    line_d[Delay-1].im = tail.im[WideW-1:ZeroLsbs];
  end

  // The weight is split in two, so that each real product takes a cycle for
  // its partial products and another for the sum. A whole 17 x 12 product
  // missed the clock in the slow corner.
  assign weight_re_high = weight_re_q[TwiddleW-1:WeightLowW];
  assign weight_im_high = weight_im_q[TwiddleW-1:WeightLowW];
  assign weight_re_low  = {1'b0, weight_re_q[WeightLowW-1:0]};
  assign weight_im_low  = {1'b0, weight_im_q[WeightLowW-1:0]};

  // Complex product with the rounding bias
  always_comb begin
    sum_re = ((ProdW'(rr_high_q) - ProdW'(ii_high_q)) <<< WeightLowW) + ProdW'(rr_low_q)
             - ProdW'(ii_low_q) + RoundBias;
    sum_im = ((ProdW'(ri_high_q) + ProdW'(ir_high_q)) <<< WeightLowW) + ProdW'(ri_low_q)
             + ProdW'(ir_low_q) + RoundBias;
  end

  // Control flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      op_valid_q <= 1'b0;
      op_tag_q <= '0;
      part_valid_q <= 1'b0;
      part_tag_q <= '0;
      result_valid_q <= 1'b0;
      result_tag_q <= '0;
    end else if (clear_i) begin
      line_valid_q <= '0;
      op_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
      result_valid_q <= 1'b0;
    end else if (advance) begin
      line_valid_q <= line_valid_d;
      op_valid_q <= op_valid_d;
      op_tag_q <= op_tag_d;
      part_valid_q <= op_valid_q;
      part_tag_q <= op_tag_q;
      result_valid_q <= part_valid_q;
      result_tag_q <= part_tag_q;
    end
  end

  // Datapath flops, not reset
  always_ff @(posedge clk_i) begin
    if (advance) begin
      line_q <= line_d;
      op_q <= op_d;
      weight_re_q <= weight_re_d;
      weight_im_q <= weight_im_d;
      rr_high_q <= op_q.re * weight_re_high;
      ii_high_q <= op_q.im * weight_im_high;
      ri_high_q <= op_q.re * weight_im_high;
      ir_high_q <= op_q.im * weight_re_high;
      rr_low_q <= op_q.re * weight_re_low;
      ii_low_q <= op_q.im * weight_im_low;
      ri_low_q <= op_q.re * weight_im_low;
      ir_low_q <= op_q.im * weight_re_low;
      result_re_q <= RoundW'(sum_re >>> ProductShift);
      result_im_q <= RoundW'(sum_im >>> ProductShift);
    end
  end

  assign out_valid_o = result_valid_q;
  assign out_tag_o   = result_tag_q;

  // Saturation
  always_comb begin
    if (result_re_q > OutMax) begin
      out_re_o = OutMax[FftW-1:0];
    end else if (result_re_q < OutMin) begin
      out_re_o = OutMin[FftW-1:0];
    end else begin
      out_re_o = result_re_q[FftW-1:0];
    end
    if (result_im_q > OutMax) begin
      out_im_o = OutMax[FftW-1:0];
    end else if (result_im_q < OutMin) begin
      out_im_o = OutMin[FftW-1:0];
    end else begin
      out_im_o = result_im_q[FftW-1:0];
    end
  end

  assign sat_o = result_valid_q && used_i &&
      (result_re_q > OutMax || result_re_q < OutMin || result_im_q > OutMax || result_im_q < OutMin);

  // The first stage only ever sees inputs with empty low bits, which it does not store
  `MRJ_ASSERT(zero_lsbs_a,
              advance && in_valid_i |-> ((in_re_i | in_im_i) & FftW'((1 << ZeroLsbs) - 1)) == '0)

  // Both halves of a butterfly belong to the same block
  `MRJ_ASSERT(pair_complete_a, advance && butterfly |-> line_valid_q[0] == in_valid_i)
  `MRJ_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `MRJ_ASSERT_KNOWN(sat_known_a, sat_o)
  `MRJ_ASSERT_KNOWN(out_known_a, out_valid_o ? {out_tag_o, out_re_o, out_im_o} : '0)

endmodule
