// Carrier wipe-off and code NCO
//
// Each replayed sample is rotated by the 8-sector carrier table and counted
// into quarter-chip steps by the code NCO. Both NCOs move only on a valid
// sample. The first window of a half reloads the words and clears both
// phases, later windows carry on where the previous one stopped.

`include "mrj_assert.svh"

module mrj_wipeoff
  import mrj_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  job_desc_t             job_i,
    input  logic                  job_start_i,
    input  logic                  abort_i,
    output logic                  pass_ready_o,
    input  logic                  pass_valid_i,
    input  pass_cmd_t             pass_i,
    input  rep_t                  rep_i,
    output mix_t                  mix_o,
    output logic      [StepW-1:0] step_o,
    output logic                  idle_o
);

  localparam int unsigned CarrW = 32;
  localparam int unsigned CodeWordW = 32;
  localparam int unsigned CodeAccW = 30;
  localparam int unsigned CodeSumW = CodeWordW + 1;
  localparam int unsigned SectorW = 3;
  localparam int unsigned LevelW = 3;

  // Sample levels and carrier tables
  logic signed [LevelW-1:0] level_i, level_q;
  logic signed [LevelW-1:0] cos_value, sin_value;
  logic [SectorW-1:0] sector;

  // The arms assign and the function returns once, because the coverage
  // counter of an arm that ends in return is never reached.
  function automatic logic signed [LevelW-1:0] level(logic [1:0] bits);
    logic signed [LevelW-1:0] value;
    unique case (bits)
      2'b00:   value = 3'sd1;
      2'b01:   value = 3'sd3;
      2'b10:   value = -3'sd1;
      default: value = -3'sd3;
    endcase
    return value;
  endfunction

  logic [CarrW-1:0] carr_word_d, carr_word_q;
  logic [CarrW-1:0] carr_phase_d, carr_phase_q;
  logic [CodeWordW-1:0] code_word_d, code_word_q;
  logic [CodeAccW-1:0] code_acc_d, code_acc_q;
  logic [CodeSumW-1:0] code_sum;

  assign sector = carr_phase_q[CarrW-1-:SectorW];

  always_comb begin
    unique case (sector)
      3'd0: {cos_value, sin_value} = {3'sd2, 3'sd1};
      3'd1: {cos_value, sin_value} = {3'sd1, 3'sd2};
      3'd2: {cos_value, sin_value} = {-3'sd1, 3'sd2};
      3'd3: {cos_value, sin_value} = {-3'sd2, 3'sd1};
      3'd4: {cos_value, sin_value} = {-3'sd2, -3'sd1};
      3'd5: {cos_value, sin_value} = {-3'sd1, -3'sd2};
      3'd6: {cos_value, sin_value} = {3'sd1, -3'sd2};
      default: {cos_value, sin_value} = {3'sd2, -3'sd1};
    endcase
  end

  assign level_i = level(rep_i.sample[1:0]);
  assign level_q = level(rep_i.sample[3:2]);

  // Mixer, exact in MixW bits because every product sum lies within +-9
  logic signed [MixW-1:0] wide_i, wide_q, wide_cos, wide_sin;
  logic signed [MixW-1:0] mixed_i, mixed_q;

  assign wide_i   = MixW'(level_i);
  assign wide_q   = MixW'(level_q);
  assign wide_cos = MixW'(cos_value);
  assign wide_sin = MixW'(sin_value);
  assign mixed_i  = wide_i * wide_cos + wide_q * wide_sin;
  assign mixed_q  = wide_q * wide_cos - wide_i * wide_sin;

  // NCOs
  assign code_sum = CodeSumW'(code_acc_q) + CodeSumW'(code_word_q);

  always_comb begin
    carr_word_d  = carr_word_q;
    carr_phase_d = carr_phase_q;
    code_word_d  = code_word_q;
    code_acc_d   = code_acc_q;

    if (rep_i.valid) begin
      carr_phase_d = carr_phase_q + carr_word_q;
      code_acc_d   = code_sum[CodeAccW-1:0];
    end

    if (pass_valid_i && pass_i.first_window) begin
      carr_word_d  = pass_i.carr_word;
      carr_phase_d = '0;
      code_word_d  = pass_i.code_word;
      code_acc_d   = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    carr_word_q  <= carr_word_d;
    carr_phase_q <= carr_phase_d;
    code_word_q  <= code_word_d;
    code_acc_q   <= code_acc_d;
  end

  // Output registers
  mix_t mix_d, mix_q;
  logic [StepW-1:0] step_d, step_q;
  logic ready_q;

  always_comb begin
    mix_d  = '0;
    step_d = '0;
    if (rep_i.valid && !abort_i && !job_start_i) begin
      mix_d = '{
          valid: 1'b1,
          i: mixed_i,
          q: mixed_q,
          seg_last: rep_i.seg_last,
          pass_last: rep_i.pass_last
      };
      step_d = code_sum[CodeAccW+:StepW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_q   <= '0;
      step_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      mix_q   <= mix_d;
      step_q  <= step_d;
      ready_q <= 1'b1;
    end
  end

  assign mix_o = mix_q;
  assign step_o = step_q;
  assign pass_ready_o = ready_q;
  assign idle_o = !mix_q.valid;

  // The top sum bit is zero for every legal code word, see StepWithinThree
  logic unused_bits;
  assign unused_bits = ^{
          code_sum[CodeSumW-1],
          job_i,
          pass_i.seek,
          pass_i.group_phase,
          pass_i.subcarrier,
          pass_i.window_start
      };

  // Assertions
  `MRJ_ASSERT_KNOWN(MixKnown, mix_o)
  `MRJ_ASSERT_KNOWN(StepKnown, step_o)
  `MRJ_ASSERT_KNOWN(RepValidKnown, rep_i.valid)
  `MRJ_ASSERT(NoPassDuringReplay, !(pass_valid_i && rep_i.valid))
  `MRJ_ASSERT(StepWithinThree, rep_i.valid |-> !code_sum[CodeSumW-1])
  `MRJ_ASSERT(StepNeedsValid, !mix_o.valid |-> step_o == '0)
  `MRJ_ASSERT(MixZeroWhenIdle, !mix_o.valid |-> mix_o == '0)
  `MRJ_ASSERT(
      MixWithinNine,
      mix_o.valid |-> mix_o.i >= -MixW'(9) && mix_o.i <= MixW'(9) && mix_o.q >= -MixW'(9) && mix_o.q <= MixW'(9))

  `MRJ_COVER(StepThree, step_o == StepW'(3))
  `MRJ_COVER(Continuation, pass_valid_i && !pass_i.first_window)

endmodule
