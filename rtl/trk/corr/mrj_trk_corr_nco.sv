// Carrier and code NCOs of the lane datapath
//
// The NCOs hold the channel's state at the first sample of the current clock.
// Each lane's phases are that state plus a constant multiple of the words, and
// the lanes still in the current epoch form a prefix, so the clock takes the
// prefix and the NCOs advance to the first lane it left. When that lane starts
// a new epoch the clock is a cut, and the update is applied to the new state.
// The carrier cycles and the chips left take each clock's advance one cycle
// late, so their adders stay off the path through the lane phases.

`include "mrj_assert.svh"

module mrj_trk_corr_nco
  import mrj_trk_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clock_i,
    input  logic                                             load_i,
    input  trk_nco_state_t                                   state_i,
    input  logic             [     ChipW-1:0]                code_len_i,
    input  logic             [LaneCountW-1:0]                avail_i,
    input  trk_lane_update_t                                 update_i,
    output logic             [  NumLanes-1:0]                lane_old_o,
    output logic             [  NumLanes-1:0][  SectorW-1:0] lane_sector_o,
    output logic             [  NumLanes-1:0][LaneChipW+3:0] lane_code_o,
    output logic                                             extra_history_o,
    output logic             [LaneCountW-1:0]                taken_o,
    output logic                                             cut_o,
    output logic             [    EpochW-1:0]                epoch_o,
    output logic                                             step_valid_o,
    output logic             [ ChipStepW-1:0]                step_o,
    output trk_nco_state_t                                   state_o
);

  localparam int unsigned LeftW = CodeChipW;
  localparam int unsigned FineW = 28;
  localparam int unsigned AdvanceW = LaneChipW + 2;

  // State, with the chips left in the epoch in place of the prompt chip
  logic [CarrW-1:0] cycles_q, cycles_d, cycles, cycles_now;
  logic signed [LaneChipW-1:0] cycles_step_q, cycles_step_d;
  logic [CarrW-1:0] phase_q, phase_d, phase;
  logic [CarrW-1:0] carr_word_q, carr_word_d, carr_word;
  logic signed [LeftW-1:0] left_q, left_d, left, left_now;
  logic signed [AdvanceW-1:0] left_step_q, left_step_d;
  logic left_wrap_q, left_wrap_d;
  logic [CodeFracW-1:0] frac_q, frac_d, frac;
  logic [CodeWordW-1:0] code_word_q, code_word_d, code_word;
  logic [EpochW-1:0] epoch_q, epoch_d, epoch;
  logic [ChipW-1:0] code_len_q, code_len;
  logic history_q, history_d, history;

  // Advance of the clock before
  assign cycles_now = cycles_q + CarrW'(cycles_step_q);
  assign left_now = left_q - LeftW'(left_step_q)
      + (left_wrap_q ? LeftW'(signed'({2'b00, code_len_q})) : '0);

  always_comb begin
    if (load_i) begin
      cycles    = state_i.carr_cycles;
      phase     = state_i.carr_phase;
      carr_word = state_i.carr_word;
      left      = LeftW'(signed'({2'b00, code_len_i})) - state_i.code_chip;
      frac      = state_i.code_frac;
      code_word = state_i.code_word;
      epoch     = state_i.epoch;
      code_len  = code_len_i;
      history   = state_i.extra_history;
    end else begin
      cycles    = cycles_now;
      phase     = phase_q;
      carr_word = carr_word_q;
      left      = left_now;
      frac      = frac_q;
      code_word = code_word_q;
      epoch     = epoch_q;
      code_len  = code_len_q;
      history   = history_q;
    end
  end

  // Lane phases, lane NumLanes only for the advance of a full clock
  logic [NumLanes:0][LanePhaseW-1:0] code_phase;
  logic [NumLanes:0][CarrLaneW-1:0] carr_phase;
  logic signed [CarrLaneW-1:0] carr_step;

  assign carr_step = CarrLaneW'(signed'(carr_word));

  for (genvar lane = 0; lane <= NumLanes; lane++) begin : g_phase
    assign code_phase[lane] = LanePhaseW'(frac) + LanePhaseW'(lane) * LanePhaseW'(code_word);
    assign carr_phase[lane] = CarrLaneW'(phase) + CarrLaneW'(lane) * carr_step;
  end

  // Lanes of the current epoch, a prefix because the code word is never negative
  logic [NumLanes:0] old_lane;
  logic [NumLanes:0] select;

  for (genvar lane = 0; lane <= NumLanes; lane++) begin : g_old
    if (lane < NumLanes) begin : g_lane
      assign old_lane[lane] = (LaneCountW'(lane) < avail_i)
          && (LeftW'(signed'({1'b0, code_phase[lane][LanePhaseW-1-:LaneChipW]})) < left);
      assign lane_sector_o[lane] = carr_phase[lane][CarrW-1-:SectorW];
      assign lane_code_o[lane] = code_phase[lane][LanePhaseW-1:FineW];
    end else begin : g_end
      assign old_lane[lane] = 1'b0;
    end
    if (lane == 0) begin : g_first
      assign select[lane] = !old_lane[lane];
    end else begin : g_next
      assign select[lane] = old_lane[lane-1] && !old_lane[lane];
    end
  end

  assign lane_old_o = old_lane[NumLanes-1:0];

  // Taken lanes and the phases of the first lane left
  logic [LaneCountW-1:0] taken;
  logic [LanePhaseW-1:0] code_next;
  logic [ CarrLaneW-1:0] carr_next;

  always_comb begin
    taken     = '0;
    code_next = '0;
    carr_next = '0;
    for (int lane = 0; lane <= NumLanes; lane++) begin
      if (select[lane]) begin
        taken     = taken | LaneCountW'(lane);
        code_next = code_next | code_phase[lane];
        carr_next = carr_next | carr_phase[lane];
      end
    end
  end

  assign taken_o = taken;
  assign cut_o   = clock_i && (taken != avail_i);
  assign epoch_o = epoch;

  // Half-chip step of the update, and its carry into the chips
  logic signed [1:0] sigma;
  logic signed [1:0] carry;
  logic [LaneChipW-1:0] chips;
  logic signed [LeftW-1:0] advance;

  always_comb begin
    sigma = 2'sd0;
    if (cut_o && update_i.valid) begin
      unique case (update_i.step)
        STEP_PLUS_HALF:  sigma = 2'sd1;
        STEP_MINUS_HALF: sigma = -2'sd1;
        default:         sigma = 2'sd0;
      endcase
    end
    if (sigma == 2'sd1 && code_next[CodeFracW-1]) begin
      carry = 2'sd1;
    end else if (sigma == -2'sd1 && !code_next[CodeFracW-1]) begin
      carry = -2'sd1;
    end else begin
      carry = 2'sd0;
    end
  end

  assign chips   = code_next[LanePhaseW-1-:LaneChipW];
  assign advance = LeftW'(signed'({1'b0, chips})) + LeftW'(carry);

  // The window keeps two chips of history where it can, so that the step back
  // of a half-chip step at a cut in front of the clock's first lane never
  // moves it backward. That step leaves one chip of history until the next
  // advance.
  logic [ChipStepW-1:0] step;

  always_comb begin
    step      = advance[ChipStepW-1:0];
    history_d = 1'b1;
    if (history) begin
      if (advance < 0) begin
        step      = '0;
        history_d = 1'b0;
      end
    end else if (advance > 0) begin
      step = ChipStepW'(advance - 1'b1);
    end else begin
      step      = '0;
      history_d = 1'b0;
    end
  end

  assign extra_history_o = history;

  // Next state
  always_comb begin
    cycles_d      = cycles;
    cycles_step_d = '0;
    phase_d       = phase;
    carr_word_d   = carr_word;
    left_d        = left;
    left_step_d   = '0;
    left_wrap_d   = 1'b0;
    frac_d        = frac;
    code_word_d   = code_word;
    epoch_d       = epoch;

    if (clock_i) begin
      cycles_step_d = carr_next[CarrLaneW-1:CarrW];
      phase_d       = carr_next[CarrW-1:0];
      left_step_d   = AdvanceW'(advance);
      frac_d        = code_next[CodeFracW-1:0] ^ {sigma != 2'sd0, {(CodeFracW - 1) {1'b0}}};
      if (cut_o) begin
        left_wrap_d = 1'b1;
        epoch_d     = epoch + 1'b1;
        if (update_i.valid) begin
          carr_word_d = update_i.carr_word;
          code_word_d = update_i.code_word;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cycles_q      <= cycles_d;
    cycles_step_q <= cycles_step_d;
    phase_q       <= phase_d;
    carr_word_q   <= carr_word_d;
    left_q        <= left_d;
    left_step_q   <= left_step_d;
    left_wrap_q   <= left_wrap_d;
    frac_q        <= frac_d;
    code_word_q   <= code_word_d;
    epoch_q       <= epoch_d;
    code_len_q    <= code_len;
    history_q     <= clock_i ? history_d : history;
  end

  // Step of the chip window, one a clock
  logic step_valid_q;
  logic [ChipStepW-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_q       <= '0;
    end else begin
      step_valid_q <= clock_i;
      step_q       <= clock_i ? step : '0;
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_o = step_q;

  always_comb begin
    state_o = '{
        extra_history: history_q,
        carr_cycles: cycles_now,
        carr_phase: phase_q,
        carr_word: carr_word_q,
        code_chip: LeftW'(signed'({2'b00, code_len_q})) - left_now,
        code_frac: frac_q,
        code_word: code_word_q,
        epoch: epoch_q
    };
  end

  // Assertions
  `MRJ_ASSERT_KNOWN(ClockKnown, clock_i)
  `MRJ_ASSERT(AdvanceWithinWindow, clock_i |-> advance >= -LeftW'(1) && advance <= LeftW'(3))
  `MRJ_ASSERT(HistoryKept, clock_i && !history |-> advance >= 0)
  `MRJ_ASSERT(OneSelect, clock_i |-> $onehot(select))
  `MRJ_ASSERT(CutKeepsLaneLeft, cut_o |-> taken < avail_i)

  `MRJ_COVER(CutAtFirstLane, cut_o && taken == '0)
  `MRJ_COVER(CutStepPlus, cut_o && sigma == 2'sd1)
  `MRJ_COVER(CutStepMinus, cut_o && sigma == -2'sd1)
  `MRJ_COVER(WindowHeld, clock_i && advance < 0)

endmodule
