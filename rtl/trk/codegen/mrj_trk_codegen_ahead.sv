// One LFSR register of a channel, 0 to 3 chips ahead
//
// Every reload condition of the three steps is decoded in parallel from the
// registered count, so no count passes through more than one adder in a clock.
// After a reload at step j the count restarts from zero, and a later step of
// the same clock reloads again only for a short-cycle count of 1 or 2.

`include "mrj_assert.svh"

module mrj_trk_codegen_ahead
  import mrj_trk_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic          [       ChipW-1:0]            state_i,
    input  logic          [       ChipW-1:0]            count_i,
    input  trk_lfsr_cfg_t                               cfg_i,
    input  logic          [LfsrStepsMax-1:0]            wrap_i,
    output logic          [  LfsrStepsMax:0][ChipW-1:0] state_o,
    output logic          [  LfsrStepsMax:0][ChipW-1:0] count_o,
    output logic          [LfsrStepsMax-1:0]            chip_o
);

  function automatic logic [ChipW-1:0] shifted(logic [ChipW-1:0] state, logic [ChipW-1:0] taps);
    return {state[ChipW-2:0], ^(state & taps)};
  endfunction

  // Shifts of the state and of the initial state
  logic [  LfsrStepsMax:0][ChipW-1:0] ahead;
  logic [LfsrStepsMax-1:0][ChipW-1:0] reloaded;

  assign ahead[0]    = state_i;
  assign reloaded[0] = cfg_i.init;

  for (genvar step = 1; step <= LfsrStepsMax; step++) begin : g_shift
    assign ahead[step] = shifted(ahead[step-1], cfg_i.taps);
    if (step < LfsrStepsMax) begin : g_init
      assign reloaded[step] = shifted(reloaded[step-1], cfg_i.taps);
    end
  end

  // Short-cycle count reached at each step when no reload came before it
  logic short_on;
  logic [LfsrStepsMax-1:0] hit;

  assign short_on = cfg_i.short_len != '0;

  for (genvar step = 0; step < LfsrStepsMax; step++) begin : g_hit
    assign hit[step] = short_on && ((count_i + ChipW'(step + 1)) == cfg_i.short_len);
  end

  // Reload at each step
  logic [LfsrStepsMax-1:0] reload;
  logic short_one;
  logic short_two;

  assign short_one = cfg_i.short_len == ChipW'(1);
  assign short_two = cfg_i.short_len == ChipW'(2);

  always_comb begin
    reload[0] = wrap_i[0] || hit[0];
    reload[1] = wrap_i[1] || (reload[0] ? short_one : hit[1]);
    reload[2] = wrap_i[2] || (reload[1] ? short_one : (reload[0] ? short_two : hit[2]));
  end

  // State and count after 0 to 3 steps, from the last reload
  always_comb begin
    state_o[0] = state_i;
    count_o[0] = count_i;
    for (int step = 1; step <= LfsrStepsMax; step++) begin
      state_o[step] = ahead[step];
      count_o[step] = count_i + ChipW'(step);
      for (int last = 0; last < step; last++) begin
        if (reload[last]) begin
          state_o[step] = reloaded[step-1-last];
          count_o[step] = ChipW'(step - 1 - last);
        end
      end
    end
  end

  // Output of the register at the chips of the three steps
  for (genvar step = 0; step < LfsrStepsMax; step++) begin : g_chip
    assign chip_o[step] = ^(state_o[step] & cfg_i.out_mask);
  end

  `MRJ_STATIC_ASSERT(ThreeSteps, LfsrStepsMax == 3)
  `MRJ_ASSERT(OneWrap, $onehot0(wrap_i) || $isunknown(wrap_i))

endmodule
