// Chip window of an LFSR channel during its visits
//
// The active state holds the current clock's 7-chip window and both registers
// at the chip after it. Both registers are looked ahead by three chips, so each
// step of the code NCO shifts the window by 0 to 3 chips in one clock. The next channel's state is primed while a visit runs, takes over in
// the cycle its first clock enters the lanes, and the state after a visit's
// last step is held for the write-back.

`include "mrj_assert.svh"

module mrj_trk_codegen_advance
  import mrj_trk_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             load_i,
    input  trk_lfsr_state_t                  load_state_i,
    input  trk_lfsr_code_t                   load_code_i,
    input  logic                             start_i,
    input  logic                             step_valid_i,
    input  logic             [ChipStepW-1:0] step_i,
    input  logic                             end_i,
    output trk_chip_window_t                 window_o,
    output logic                             state_valid_o,
    output trk_lfsr_state_t                  state_o
);

  localparam int unsigned ExtW = WindowChips + LfsrStepsMax;

  // Primed state of the next visit
  trk_lfsr_state_t primed_q;
  trk_lfsr_code_t  primed_code_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      primed_q      <= load_state_i;
      primed_code_q <= load_code_i;
    end
  end

  // Active state
  trk_lfsr_state_t active_q, active_d;
  trk_lfsr_code_t active_code_q, active_code_d;
  logic [ChipW-1:0] last_q, last_d;

  // Period ends within the next three chips. The code is longer than three
  // chips, so a register that wraps cannot wrap again in the same clock.
  logic [LfsrStepsMax-1:0] wrap;

  for (genvar step = 0; step < LfsrStepsMax; step++) begin : g_wrap
    assign wrap[step] = (active_q.regs.index + ChipW'(step)) == last_q;
  end

  // Both registers and the index after 0 to 3 steps
  logic [LfsrStepsMax:0][ChipW-1:0] a_state, a_count, b_state, b_count;
  logic [LfsrStepsMax-1:0] a_chip, b_chip;
  trk_lfsr_regs_t [LfsrStepsMax:0] regs;

  mrj_trk_codegen_ahead u_ahead_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .state_i(active_q.regs.a_state),
      .count_i(active_q.regs.a_count),
      .cfg_i  (active_code_q.a),
      .wrap_i (wrap),
      .state_o(a_state),
      .count_o(a_count),
      .chip_o (a_chip)
  );

  mrj_trk_codegen_ahead u_ahead_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .state_i(active_q.regs.b_state),
      .count_i(active_q.regs.b_count),
      .cfg_i  (active_code_q.b),
      .wrap_i (wrap),
      .state_o(b_state),
      .count_o(b_count),
      .chip_o (b_chip)
  );

  always_comb begin
    for (int step = 0; step <= LfsrStepsMax; step++) begin
      regs[step] = '{
          a_state: a_state[step],
          a_count: a_count[step],
          b_state: b_state[step],
          b_count: b_count[step],
          index: active_q.regs.index + ChipW'(step)
      };
      for (int last = 0; last < step; last++) begin
        if (wrap[last]) begin
          regs[step].index = ChipW'(step - 1 - last);
        end
      end
    end
  end

  // Chips base to base + 9
  logic [ExtW-1:0] chips;

  assign chips[ExtW-1:WindowChips] = a_chip ^ b_chip;
  assign chips[WindowChips-1:0] = active_q.window;

  // Shift by the step of the clock
  trk_chip_window_t [LfsrStepsMax:0] shifted;
  trk_lfsr_state_t advanced;

  for (genvar step = 0; step <= LfsrStepsMax; step++) begin : g_shifted
    assign shifted[step] = chips[step+:WindowChips];
  end

  always_comb begin
    advanced = active_q;
    if (step_valid_i) begin
      advanced.regs   = regs[step_i];
      advanced.window = shifted[step_i];
    end
  end

  // Takeover at the visit's first clock, which a load in the same cycle reaches
  always_comb begin
    active_d      = advanced;
    active_code_d = active_code_q;
    last_d        = last_q;
    if (start_i) begin
      active_d      = load_i ? load_state_i : primed_q;
      active_code_d = load_i ? load_code_i : primed_code_q;
      last_d        = active_code_d.code_len - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    active_q      <= active_d;
    active_code_q <= active_code_d;
    last_q        <= last_d;
  end

  assign window_o = active_q.window;

  // Write-back
  trk_lfsr_state_t writeback_q;
  logic writeback_valid_q;

  always_ff @(posedge clk_i) begin
    if (end_i) begin
      writeback_q <= advanced;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_valid_q <= 1'b0;
    end else begin
      writeback_valid_q <= end_i;
    end
  end

  assign state_valid_o = writeback_valid_q;
  assign state_o       = writeback_q;

  // Assertions
  `MRJ_ASSERT_KNOWN(ControlKnown, {load_i, start_i, step_valid_i, end_i})
  `MRJ_ASSERT_KNOWN(StepKnown, step_valid_i ? step_i : '0)
  `MRJ_ASSERT(StepAtStartIsLast, start_i && step_valid_i |-> end_i)
  `MRJ_ASSERT(OneWrapAClock, step_valid_i |-> $onehot0(wrap))
  `MRJ_ASSERT(CodeLongEnough, step_valid_i |-> active_code_q.code_len >= ChipW'(MinCodeLen))
  `MRJ_ASSERT(IndexInCode, step_valid_i |-> active_q.regs.index < active_code_q.code_len)

endmodule
