// Closing step of an update: words, C/N0, bump counts and the loop state

`include "mrj_assert.svh"

module mrj_trk_loops_close
  import mrj_trk_pkg::*;
(
    input  trk_loop_chan_t                   state_i,
    // verilator lint_off UNUSEDSIGNAL
    // The closing step reads few fields of the interval and the settings.
    input  trk_interval_t                    interval_i,
    input  trk_loop_cfg_t                    cfg_i,
    input  trk_lock_cfg_t                    lock_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             cn0_on_i,
    input  logic                             estimate_i,
    input  logic                             num_positive_i,
    input  logic                             den_positive_i,
    input  logic signed      [     AluW-1:0] cn0_raw_i,
    input  logic                             very_early_above_i,
    input  logic                             very_late_above_i,
    input  logic signed      [   AngleW-1:0] angle_i,
    input  logic signed      [     AluW-1:0] offset_i,
    input  logic             [    CarrW-1:0] delta_i,
    output trk_loop_chan_t                   state_o,
    output trk_loop_events_t                 events_o,
    output trk_step_e                        step_o,
    output logic             [    CarrW-1:0] carr_word_o,
    output logic             [CodeWordW-1:0] code_word_o
);

  always_comb begin
    logic signed [AluW-1:0] span;
    logic weak_interval;
    logic bump_counting;
    logic [BumpW-1:0] early;
    logic [BumpW-1:0] late;
    logic [BumpW-1:0] seen;

    // Words, the code word clamped through its offset from w0
    span = AluW'(cfg_i.code_word >> CodeClampShift);
    if (offset_i < -span) begin
      code_word_o = cfg_i.code_word - CodeWordW'(span);
    end else if (offset_i > span) begin
      code_word_o = cfg_i.code_word + CodeWordW'(span);
    end else begin
      code_word_o = cfg_i.code_word + CodeWordW'(offset_i);
    end
    carr_word_o = cfg_i.carr_word + delta_i;

    weak_interval = 1'b0;
    state_o = state_i;
    events_o = '0;
    step_o = STEP_NONE;

    // C/N0
    if (cn0_on_i) begin
      state_o.cn0_epochs = interval_i.epochs;
      if (estimate_i) begin
        if (!num_positive_i) begin
          state_o.cn0 = '0;
        end else if (!den_positive_i) begin
          state_o.cn0 = Cn0W'(Cn0Max);
        end else if (cn0_raw_i < 0) begin
          state_o.cn0 = '0;
        end else if (cn0_raw_i > AluW'(Cn0Max)) begin
          state_o.cn0 = Cn0W'(Cn0Max);
        end else begin
          state_o.cn0 = Cn0W'(cn0_raw_i);
        end
        state_o.cn0_valid = 1'b1;
        state_o.sum_abs   = '0;
        state_o.sum_quad  = '0;
        state_o.sum_power = '0;
        state_o.cn0_count = '0;
      end else begin
        state_o.cn0_count = state_i.cn0_count + 1'b1;
      end
    end

    // Bump jumping, counted in TRACK before the state changes
    bump_counting = cfg_i.bump_on && state_i.mode == LOOP_TRACK;
    early = state_i.bump_early + BumpW'(very_early_above_i);
    late = state_i.bump_late + BumpW'(very_late_above_i);
    seen = state_i.bump_seen + 1'b1;
    if (bump_counting) begin
      state_o.bump_early = early;
      state_o.bump_late  = late;
      state_o.bump_seen  = seen;
      if (seen >= cfg_i.bump_window) begin
        if (early >= cfg_i.bump_count && early > late) begin
          step_o = STEP_PLUS_HALF;
        end else if (late >= cfg_i.bump_count && late > early) begin
          step_o = STEP_MINUS_HALF;
        end
        state_o.bump_early = '0;
        state_o.bump_late  = '0;
        state_o.bump_seen  = '0;
      end
    end

    // Loop state
    if (state_i.mode == LOOP_PULL_IN) begin
      if (state_i.pl >= LockW'(lock_cfg_i.pl_lock)) begin
        state_o.mode = LOOP_TRACK;
        state_o.loss = '0;
        state_o.bump_early = '0;
        state_o.bump_late = '0;
        state_o.bump_seen = '0;
        events_o.phase_lock = 1'b1;
      end
    end else begin
      weak_interval = state_i.pl < LockW'(lock_cfg_i.pl_loss)
          || (state_o.cn0_valid && state_o.cn0 < lock_cfg_i.cn0_loss);
      if (!weak_interval) begin
        state_o.loss = '0;
      end else if (state_i.loss != '1) begin
        state_o.loss = state_i.loss + 1'b1;
      end
      if (lock_cfg_i.loss_count != '0 && state_o.loss >= lock_cfg_i.loss_count) begin
        state_o.mode = LOOP_PULL_IN;
        state_o.loss = '0;
        events_o.loss_of_lock = 1'b1;
      end
    end

    // Previous interval for the frequency error
    state_o.prev_valid = 1'b1;
    state_o.prev_epoch = interval_i.last_epoch;
    state_o.prev_epochs = interval_i.epochs;
    state_o.prev_angle = angle_i;
    state_o.prev_four_quadrant = interval_i.four_quadrant;
  end

`ifdef MRJ_ASSERTIONS_ON
  OneLockEvent :
  assert final ($isunknown(state_i) || !(events_o.phase_lock && events_o.loss_of_lock))
  else $error("%m: OneLockEvent failed");
`endif

endmodule
