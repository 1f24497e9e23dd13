// One correlator lane: carrier wipe-off and the replica signs of the five taps

`include "mrj_assert.svh"

module mrj_trk_corr_lane
  import mrj_trk_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             valid_i,
    input  logic             [  SampleW-1:0] sample_i,
    input  logic             [  SectorW-1:0] sector_i,
    input  logic             [LaneChipW+3:0] code_i,
    input  trk_chip_window_t                 window_i,
    input  logic                             extra_history_i,
    input  logic                             boc_i,
    input  logic             [  OffsetW-1:0] offset_near_i,
    input  logic             [  OffsetW-1:0] offset_far_i,
    output logic signed      [     MixW-1:0] mix_i_o,
    output logic signed      [     MixW-1:0] mix_q_o,
    output logic             [  NumTaps-1:0] negate_o
);

  localparam int unsigned LevelW = 3;
  localparam int unsigned TapW = LaneChipW + 6;
  localparam int unsigned SubChipW = 4;

  // Sample levels and the 8-sector table
  logic signed [LevelW-1:0] level_i, level_q;
  logic signed [LevelW-1:0] cos_value, sin_value;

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

  assign level_i = level(sample_i[1:0]);
  assign level_q = level(sample_i[3:2]);

  always_comb begin
    unique case (sector_i)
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

  // Mixer, multiplying by the conjugate of the carrier
  logic signed [MixW-1:0] wide_i, wide_q, wide_cos, wide_sin;
  logic signed [MixW-1:0] mixed_i, mixed_q;

  assign wide_i   = MixW'(level_i);
  assign wide_q   = MixW'(level_q);
  assign wide_cos = MixW'(cos_value);
  assign wide_sin = MixW'(sin_value);
  assign mixed_i  = wide_i * wide_cos + wide_q * wide_sin;
  assign mixed_q  = wide_q * wide_cos - wide_i * wide_sin;

  assign mix_i_o  = valid_i ? mixed_i : '0;
  assign mix_q_o  = valid_i ? mixed_q : '0;

  // Taps in 1/16 chip from the window's first chip, one or two chips behind prompt
  logic signed [TapW-1:0] offset[NumTaps];
  logic signed [TapW-1:0] tap[NumTaps];
  logic [NumTaps-1:0] chip;

  assign offset[TAP_VE] = TapW'(offset_far_i);
  assign offset[TAP_E]  = TapW'(offset_near_i);
  assign offset[TAP_P]  = '0;
  assign offset[TAP_L]  = -TapW'(offset_near_i);
  assign offset[TAP_VL] = -TapW'(offset_far_i);

  for (genvar index = 0; index < NumTaps; index++) begin : g_tap
    logic [TapW-SubChipW-1:0] position;

    assign tap[index] = TapW'(code_i) + TapW'({extra_history_i, !extra_history_i, 4'b0000}) + offset[index];
    assign position = tap[index][TapW-1:SubChipW];

    always_comb begin
      chip[index] = 1'b0;
      for (int entry = 0; entry < WindowChips; entry++) begin
        if (position == (TapW - SubChipW)'(entry)) begin
          chip[index] = window_i[entry];
        end
      end
    end

    assign negate_o[index] = valid_i && (chip[index] ^ (boc_i && tap[index][SubChipW-1]));

    `MRJ_ASSERT(TapInWindow,
                valid_i |-> !tap[index][TapW-1] && position < (TapW - SubChipW)'(WindowChips))
  end

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, valid_i)
  `MRJ_ASSERT_KNOWN(SampleKnown, valid_i ? sample_i : '0)
  `MRJ_ASSERT_KNOWN(WindowKnown, valid_i ? window_i : '0)

endmodule
