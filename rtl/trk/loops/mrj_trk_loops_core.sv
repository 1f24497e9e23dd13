// Arithmetic of one loop update, from one interval and the channel's loop state.
//
// A CORDIC runs on P, E and L (and VE and VL when bump jumping counts) while a
// small ALU steps through a fixed micro-program: C/N0 sums and estimate, lock
// value, discriminators, carrier and code filters. The ALU has a 72-bit
// adder, a rounding shifter, a multiplier that takes eight bits of its second
// operand a clock and a serial divider. The loop state is not kept here: the
// core updates the caller's copy in place through state_o and state_write_o,
// and holds the update and the status until the next start.

`include "mrj_assert.svh"

module mrj_trk_loops_core
  import mrj_trk_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  trk_interval_t                      interval_i,
    input  trk_loop_chan_t                     state_i,
    input  trk_loop_cfg_t                      cfg_i,
    input  trk_profile_t     [NumProfiles-1:0] profiles_i,
    input  trk_lock_cfg_t                      lock_cfg_i,
    output logic                               busy_o,
    output logic                               done_o,
    output trk_update_t                        update_o,
    output trk_loop_status_t                   status_o,
    output logic                               state_write_o,
    output trk_loop_chan_t                     state_o
);

  localparam int unsigned PcW = 7;
  localparam int unsigned CordicRuns = 5;
  localparam int unsigned CordicRunW = 3;
  localparam int unsigned LockShift = 13;
  localparam int unsigned LockPartW = NormW - LockShift;
  localparam int unsigned NumTemps = 2;
  localparam int unsigned TapIW = IntervalW + 1;
  localparam int unsigned MulDigits = (MulOperandW + MulDigitW - 1) / MulDigitW;
  localparam int unsigned MulDigitIndexW = $clog2(MulDigits);
  // The C/N0 value before its clamp is at most 2^13 x 24,660 in magnitude, and
  // the code word's offset from w0 before its clamp stays within 2^35.
  localparam int unsigned Cn0RawW = 30;
  localparam int unsigned CodeOffsetW = 40;
  localparam logic signed [AluW-1:0] SatHigh = (AluW'(1) <<< LoopSatExp) - 1;
  localparam logic signed [AluW-1:0] SatLow = -(AluW'(1) <<< LoopSatExp);
  localparam logic signed [AluW-1:0] RoundOne = 1;

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_RUN,
    CORE_END
  } core_state_e;

  core_state_e core_q;
  logic [PcW-1:0] pc_q;
  logic active_q;
  logic estimate_q;
  logic signed [AluW-1:0] temp_q[NumTemps];
  logic signed [Cn0RawW-1:0] cn0_raw_q;
  logic num_check_q;
  logic den_check_q;
  logic num_positive_q;
  logic den_positive_q;
  logic signed [WordDeltaW-1:0] delta_q;
  logic signed [CodeOffsetW-1:0] code_offset_q;
  logic signed [DiscW-1:0] code_q;
  logic signed [LockW-1:0] lock_q;
  logic [MulDigitIndexW-1:0] mul_digit_q;
  logic signed [AluW-1:0] mul_sum_q;
  logic done_q;
  trk_update_t update_q;
  logic signed [LockW-1:0] status_pl_q;
  logic status_cn0_valid_q;
  trk_loop_events_t events_q;

  // CORDIC runs in the order P, E, L, VE, VL
  logic [CordicRunW-1:0] launched_q;
  logic [CordicRunW-1:0] finished_q;
  logic signed [AngleW-1:0] p_theta2_q;
  logic signed [AngleW-1:0] p_theta4_q;
  logic signed [LockPartW-1:0] lock_a_q;
  logic signed [LockPartW-1:0] lock_b_q;
  logic [MagW-1:0] prompt_mag_q;
  logic [MagW-1:0] early_mag_q;
  logic [MagW-1:0] late_mag_q;
  logic very_early_above_q;
  logic very_late_above_q;

  trk_uop_t micro;
  logic enabled;
  logic step_done;
  trk_profile_t profile;
  trk_coef_t coef;
  logic signed [AluW-1:0] operand_a;
  logic signed [AluW-1:0] operand_b;
  logic [MulOperandW-1:0] mul_operand;
  logic [MulDigits*MulDigitW-1:0] mul_digits;
  logic [MulDigitW-1:0] mul_digit;
  logic signed [AluW-1:0] mul_partial;
  logic mul_last;
  logic signed [AluW-1:0] result;
  logic [CoefShiftW-1:0] amount;
  logic signed [AluW-1:0] shift_in;
  logic signed [AluW-1:0] shifted;
  logic signed [AluW-1:0] sum;
  logic signed [AluW-1:0] mul_next;
  logic [LogW-1:0] log_value;
  logic [CordicRunW-1:0] runs_needed;
  trk_loop_chan_t state;
  logic cordic_start;
  logic cordic_busy;
  logic cordic_done;
  trk_tap_e cordic_tap;
  trk_tap_e finished_tap;
  trk_int_iq_t cordic_sums;
  logic signed [CordicInW-1:0] cordic_x;
  logic signed [CordicInW-1:0] cordic_y;
  logic signed [AngleW-1:0] cordic_theta2;
  logic signed [AngleW-1:0] cordic_theta4;
  logic [MagW-1:0] cordic_magnitude;
  logic signed [NormW-1:0] cordic_xn;
  logic signed [NormW-1:0] cordic_yn;
  logic div_start;
  logic div_busy;
  logic div_done;
  logic signed [DiscW-1:0] div_quotient;
  logic signed [AngleW-1:0] phase_error;
  logic signed [AngleW-1:0] freq_error;
  logic signed [TapIW-1:0] prompt_i;
  logic signed [TapIW-1:0] prompt_q;
  logic signed [AluW-1:0] lock_b;
  logic cn0_on;
  logic [Cn0CountW:0] cn0_target;
  trk_loop_chan_t loaded;

  function automatic logic signed [AluW-1:0] absolute(logic signed [AluW-1:0] value);
    return value[AluW-1] ? -value : value;
  endfunction

  assign state = state_i;

  // Channel settings of this interval
  assign profile = (state.mode == LOOP_PULL_IN) ? profiles_i[cfg_i.profile_pull_in]
                                                  : profiles_i[cfg_i.profile_track];
  always_comb begin
    unique case (micro.coef)
      COEF_KP0: coef = profile.kp0;
      COEF_KP1: coef = profile.kp1;
      COEF_KP2: coef = profile.kp2;
      COEF_KF1: coef = profile.kf1;
      COEF_KF2: coef = profile.kf2;
      COEF_KC0: coef = profile.kc0;
      default:  coef = profile.kc1;
    endcase
  end

  assign cn0_on = lock_cfg_i.cn0_log2 != '0;
  assign cn0_target = (Cn0CountW + 1)'(1) << lock_cfg_i.cn0_log2;
  assign prompt_i = TapIW'(interval_i.sums[TAP_P].i);
  assign prompt_q = TapIW'(interval_i.sums[TAP_P].q);

  // State at start, with the C/N0 sums cleared when the interval length changes
  always_comb begin
    loaded = state_i;
    if (cn0_on && state_i.cn0_count != '0 && state_i.cn0_epochs != interval_i.epochs) begin
      loaded.sum_abs   = '0;
      loaded.sum_quad  = '0;
      loaded.sum_power = '0;
      loaded.cn0_count = '0;
    end
  end

  // Discriminator angles
  always_comb begin
    logic signed [AngleW-1:0] difference;
    logic usable;
    phase_error = interval_i.four_quadrant ? p_theta4_q : p_theta2_q;
    difference = p_theta4_q - state.prev_angle;
    usable = state.prev_valid
        && state.prev_epoch == interval_i.last_epoch - EpochW'(interval_i.epochs)
        && state.prev_epochs == interval_i.epochs;
    if (!usable) begin
      freq_error = '0;
    end else if (interval_i.four_quadrant && state.prev_four_quadrant) begin
      freq_error = difference;
    end else begin
      freq_error = AngleW'($signed(difference[AngleW-2:0]));
    end
  end

  assign lock_b = AluW'(lock_b_q);

  // Operand A
  always_comb begin
    unique case (micro.a)
      SRC_T0: operand_a = temp_q[0];
      SRC_T1: operand_a = temp_q[1];
      SRC_T2: operand_a = AluW'(cn0_raw_q);
      SRC_F1: operand_a = AluW'(state.f1);
      SRC_F2: operand_a = AluW'(state.f2);
      SRC_C2: operand_a = AluW'(state.c2);
      SRC_DW: operand_a = AluW'(delta_q);
      SRC_PL: operand_a = AluW'(state.pl);
      SRC_SA: operand_a = AluW'({1'b0, state.sum_abs});
      SRC_SQ: operand_a = AluW'(state.sum_quad);
      SRC_SQ_ABS: operand_a = absolute(AluW'(state.sum_quad));
      SRC_SW: operand_a = AluW'({1'b0, state.sum_power});
      SRC_SW_K: operand_a = AluW'({1'b0, state.sum_power}) <<< lock_cfg_i.cn0_log2;
      SRC_EP: operand_a = AluW'(phase_error);
      SRC_EF: operand_a = AluW'(freq_error);
      SRC_CODE: operand_a = AluW'(code_q);
      SRC_LOCK: operand_a = AluW'(lock_q);
      SRC_ME: operand_a = AluW'({1'b0, early_mag_q});
      SRC_I_ABS: operand_a = absolute(AluW'(prompt_i));
      SRC_Q_ABS: operand_a = absolute(AluW'(prompt_q));
      SRC_LOCK_A: operand_a = AluW'(lock_a_q);
      SRC_LOCK_B_ABS: operand_a = absolute(lock_b);
      SRC_EPOCHS: operand_a = AluW'({1'b0, interval_i.epochs});
      default: operand_a = '0;
    endcase
  end

  // Operand B, a subset of the sources
  always_comb begin
    unique case (micro.b)
      SRC_T0: operand_b = temp_q[0];
      SRC_T1: operand_b = temp_q[1];
      SRC_PL: operand_b = AluW'(state.pl);
      SRC_SW: operand_b = AluW'({1'b0, state.sum_power});
      SRC_ML: operand_b = AluW'({1'b0, late_mag_q});
      SRC_I_ABS: operand_b = absolute(AluW'(prompt_i));
      SRC_Q_SIGN: operand_b = prompt_i[TapIW-1] ? -AluW'(prompt_q) : AluW'(prompt_q);
      SRC_CN0_OFFSET: operand_b = AluW'(Cn0Offset);
      default: operand_b = '0;
    endcase
  end

  // Multiplier operand, taken a digit at a time
  always_comb begin
    unique case (micro.mul)
      MUL_MANT: mul_operand = MulOperandW'(coef.mant);
      MUL_EPOCHS: mul_operand = MulOperandW'(interval_i.epochs);
      MUL_AID: mul_operand = MulOperandW'(cfg_i.aid_ratio);
      MUL_CN0_SCALE: mul_operand = MulOperandW'(Cn0Scale);
      MUL_EPOCH_MS: mul_operand = MulOperandW'(cfg_i.epoch_ms);
      default: mul_operand = operand_a[MulOperandW-1:0];
    endcase
  end

  // Operands stay still for the whole step, so we only count the digits
  assign mul_digits = (MulDigits * MulDigitW)'(mul_operand);
  assign mul_digit = mul_digits[mul_digit_q*MulDigitW+:MulDigitW];
  assign mul_partial = AluW'(operand_a * $signed({1'b0, mul_digit}));
  assign mul_next = mul_sum_q + (mul_partial <<< (mul_digit_q * MulDigitW));
  assign mul_last = (mul_digits >> ((32'(mul_digit_q) + 1) * MulDigitW)) == '0;

  // Rounded shift, rshr(x, s) = ((x >>> (s - 1)) + 1) >>> 1
  always_comb begin
    unique case (micro.amount)
      AMT_PL:  amount = CoefShiftW'(lock_cfg_i.pl_shift);
      AMT_16:  amount = CoefShiftW'(16);
      AMT_32:  amount = CoefShiftW'(32);
      default: amount = coef.shift;
    endcase
    shift_in = (micro.op == UOP_MULK) ? (operand_a <<< 32) : operand_a;
    if (amount == '0) begin
      shifted = shift_in;
    end else begin
      shifted = ((shift_in >>> (amount - 1'b1)) + RoundOne) >>> 1;
    end
  end

  mrj_trk_loops_log u_log (
      .value_i(operand_a),
      .log_o  (log_value)
  );

  // ALU result
  assign sum = operand_a + ((micro.op == UOP_SUB) ? -operand_b : operand_b);
  always_comb begin
    unique case (micro.op)
      UOP_SAT: result = (sum > SatHigh) ? SatHigh : ((sum < SatLow) ? SatLow : sum);
      UOP_RSHR, UOP_MULK: result = shifted;
      UOP_LG: result = AluW'(log_value);
      UOP_MUL: result = mul_next;
      UOP_DIV: result = AluW'(div_quotient);
      default: result = sum;
    endcase
  end

  // Step control
  mrj_trk_loops_program #(
      .PcW(PcW)
  ) u_program (
      .pc_i (pc_q),
      .uop_o(micro)
  );

  always_comb begin
    unique case (micro.when)
      WHEN_CN0: enabled = cn0_on;
      WHEN_ESTIMATE: enabled = estimate_q;
      default: enabled = 1'b1;
    endcase
  end

  always_comb begin
    step_done = 1'b1;
    if (core_q != CORE_RUN || !enabled) begin
      step_done = core_q == CORE_RUN;
    end else begin
      unique case (micro.op)
        UOP_MUL: step_done = active_q && mul_last;
        UOP_DIV: step_done = active_q && div_done;
        UOP_WAIT_P: step_done = finished_q != '0;
        UOP_WAIT_EL: step_done = finished_q >= CordicRunW'(3);
        UOP_WAIT_ALL: step_done = finished_q == runs_needed;
        default: step_done = 1'b1;
      endcase
    end
  end

  assign div_start = core_q == CORE_RUN && enabled && micro.op == UOP_DIV && !active_q;

  mrj_trk_loops_div u_div (
      .clk_i,
      .rst_ni,
      .start_i      (div_start),
      .negative_i   (operand_a[AluW-1]),
      .numerator_i  (DivW'(absolute(operand_a))),
      .denominator_i(DivW'(operand_b)),
      .busy_o       (div_busy),
      .done_o       (div_done),
      .quotient_o   (div_quotient)
  );

  // CORDIC scheduling
  assign runs_needed = (cfg_i.bump_on && state.mode == LOOP_TRACK) ? CordicRunW'(CordicRuns)
                                                                     : CordicRunW'(3);
  always_comb begin
    unique case (launched_q)
      3'd0: cordic_tap = TAP_P;
      3'd1: cordic_tap = TAP_E;
      3'd2: cordic_tap = TAP_L;
      3'd3: cordic_tap = TAP_VE;
      default: cordic_tap = TAP_VL;
    endcase
    unique case (finished_q)
      3'd0: finished_tap = TAP_P;
      3'd1: finished_tap = TAP_E;
      3'd2: finished_tap = TAP_L;
      3'd3: finished_tap = TAP_VE;
      default: finished_tap = TAP_VL;
    endcase
  end
  assign cordic_start = core_q == CORE_RUN && launched_q < runs_needed
      && (launched_q == '0 ? !cordic_busy : cordic_done);
  always_comb begin
    unique case (cordic_tap)
      TAP_VE:  cordic_sums = interval_i.sums[TAP_VE];
      TAP_E:   cordic_sums = interval_i.sums[TAP_E];
      TAP_L:   cordic_sums = interval_i.sums[TAP_L];
      TAP_VL:  cordic_sums = interval_i.sums[TAP_VL];
      default: cordic_sums = interval_i.sums[TAP_P];
    endcase
  end

  assign cordic_x = CordicInW'(cordic_sums.i);
  assign cordic_y = CordicInW'(cordic_sums.q);

  mrj_trk_loops_cordic u_cordic (
      .clk_i,
      .rst_ni,
      .start_i    (cordic_start),
      .x_i        (cordic_x),
      .y_i        (cordic_y),
      .busy_o     (cordic_busy),
      .done_o     (cordic_done),
      .theta2_o   (cordic_theta2),
      .theta4_o   (cordic_theta4),
      .magnitude_o(cordic_magnitude),
      .xn_o       (cordic_xn),
      .yn_o       (cordic_yn)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launched_q <= '0;
      finished_q <= '0;
      p_theta2_q <= '0;
      p_theta4_q <= '0;
      lock_a_q <= '0;
      lock_b_q <= '0;
      prompt_mag_q <= '0;
      early_mag_q <= '0;
      late_mag_q <= '0;
      very_early_above_q <= 1'b0;
      very_late_above_q <= 1'b0;
    end else begin
      if (start_i) begin
        launched_q <= '0;
        finished_q <= '0;
      end else begin
        if (cordic_start) begin
          launched_q <= launched_q + 1'b1;
        end
        if (cordic_done && core_q == CORE_RUN) begin
          finished_q <= finished_q + 1'b1;
          unique case (finished_tap)
            TAP_E:  early_mag_q <= cordic_magnitude;
            TAP_L:  late_mag_q <= cordic_magnitude;
            TAP_VE: very_early_above_q <= cordic_magnitude > prompt_mag_q;
            TAP_VL: very_late_above_q <= cordic_magnitude > prompt_mag_q;
            default: begin
              prompt_mag_q <= cordic_magnitude;
              p_theta2_q <= cordic_theta2;
              p_theta4_q <= cordic_theta4;
              lock_a_q <= LockPartW'(cordic_xn >>> LockShift);
              lock_b_q <= LockPartW'(cordic_yn >>> LockShift);
            end
          endcase
        end
      end
    end
  end

  // Closing step
  trk_loop_chan_t closing;
  trk_loop_events_t closing_events;
  trk_step_e closing_step;
  logic [CarrW-1:0] carr_word;
  logic [CodeWordW-1:0] code_word;

  mrj_trk_loops_close u_close (
      .state_i           (state),
      .interval_i,
      .cfg_i,
      .lock_cfg_i,
      .cn0_on_i          (cn0_on),
      .estimate_i        (estimate_q),
      .num_positive_i    (num_positive_q),
      .den_positive_i    (den_positive_q),
      .cn0_raw_i         (AluW'(cn0_raw_q)),
      .very_early_above_i(very_early_above_q),
      .very_late_above_i (very_late_above_q),
      .angle_i           (p_theta4_q),
      .offset_i          (AluW'(code_offset_q)),
      .delta_i           (delta_q[CarrW-1:0]),
      .state_o           (closing),
      .events_o          (closing_events),
      .step_o            (closing_step),
      .carr_word_o       (carr_word),
      .code_word_o       (code_word)
  );

  // Loop state writes. The caller takes state_o in every busy cycle, so the
  // write enable does not wait for the end of a step.
  always_comb begin
    state_o = state;
    unique case (core_q)
      CORE_IDLE: begin
        if (start_i) begin
          state_o = loaded;
        end
      end
      CORE_RUN: begin
        if (step_done && enabled) begin
          unique case (micro.dst)
            DST_F1:  state_o.f1 = LoopStateW'(result);
            DST_F2:  state_o.f2 = LoopStateW'(result);
            DST_C2:  state_o.c2 = LoopStateW'(result);
            DST_PL:  state_o.pl = LockW'(result);
            DST_SA:  state_o.sum_abs = SumAbsW'(result);
            DST_SQ:  state_o.sum_quad = SumQuadW'(result);
            DST_SW:  state_o.sum_power = SumPowerW'(result);
            default: ;
          endcase
        end
      end
      default: begin
        state_o = closing;
      end
    endcase
  end

  assign state_write_o = start_i || core_q != CORE_IDLE;

  // Sequencer and register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q <= CORE_IDLE;
      pc_q <= '0;
      active_q <= 1'b0;
      estimate_q <= 1'b0;
      for (int index = 0; index < NumTemps; index++) begin
        temp_q[index] <= '0;
      end
      cn0_raw_q <= '0;
      num_check_q <= 1'b0;
      den_check_q <= 1'b0;
      num_positive_q <= 1'b0;
      den_positive_q <= 1'b0;
      delta_q <= '0;
      code_offset_q <= '0;
      code_q <= '0;
      lock_q <= '0;
      mul_digit_q <= '0;
      mul_sum_q <= '0;
      done_q <= 1'b0;
      update_q <= '0;
      status_pl_q <= '0;
      status_cn0_valid_q <= 1'b0;
      events_q <= '0;
    end else begin
      done_q <= 1'b0;
      num_check_q <= 1'b0;
      den_check_q <= 1'b0;

      // Signs of num and den, taken from T1 and T0 in the clock after each
      if (num_check_q) begin
        num_positive_q <= temp_q[1] > 0;
      end
      if (den_check_q) begin
        den_positive_q <= temp_q[0] > 0;
      end

      unique case (core_q)
        CORE_IDLE: begin
          if (start_i) begin
            core_q <= CORE_RUN;
            pc_q <= '0;
            active_q <= 1'b0;
            estimate_q <= cn0_on && ({1'b0, loaded.cn0_count} + 1'b1) == cn0_target;
          end
        end
        CORE_RUN: begin
          if (enabled && micro.op == UOP_MUL) begin
            if (!active_q) begin
              mul_digit_q <= '0;
              mul_sum_q   <= '0;
            end else begin
              mul_digit_q <= mul_digit_q + 1'b1;
              mul_sum_q   <= mul_next;
            end
          end
          if (enabled && (micro.op == UOP_MUL || micro.op == UOP_DIV)) begin
            active_q <= !step_done;
          end
          if (step_done) begin
            pc_q <= pc_q + 1'b1;
            if (micro.op == UOP_END) begin
              core_q <= CORE_END;
            end
          end
          if (step_done && enabled) begin
            unique case (micro.dst)
              DST_T0:   temp_q[0] <= result;
              DST_T1:   temp_q[1] <= result;
              DST_T2:   cn0_raw_q <= Cn0RawW'(result);
              DST_NUM: begin
                temp_q[1]   <= result;
                num_check_q <= 1'b1;
              end
              DST_DEN: begin
                temp_q[0]   <= result;
                den_check_q <= 1'b1;
              end
              DST_DW:   delta_q <= WordDeltaW'(result);
              DST_WORD: code_offset_q <= CodeOffsetW'(result);
              DST_CODE: code_q <= DiscW'(result);
              DST_LOCK: lock_q <= LockW'(result);
              default:  ;
            endcase
          end
        end
        default: begin
          core_q <= CORE_IDLE;
          status_pl_q <= closing.pl;
          status_cn0_valid_q <= closing.cn0_valid;
          events_q <= closing_events;
          update_q <= '{
              channel: interval_i.channel,
              tag: interval_i.tag,
              target_epoch: interval_i.last_epoch + EpochW'(2),
              carr_word: carr_word,
              code_word: code_word,
              step: closing_step,
              loop_state: closing.mode,
              cn0: closing.cn0
          };
          done_q <= 1'b1;
        end
      endcase
    end
  end

  assign busy_o = core_q != CORE_IDLE;
  assign done_o = done_q;
  assign update_o = update_q;
  assign status_o = '{
          channel: update_q.channel,
          tag: update_q.tag,
          mode: update_q.loop_state,
          pl: status_pl_q,
          cn0_valid: status_cn0_valid_q,
          cn0: update_q.cn0,
          ev_phase_lock: events_q.phase_lock,
          ev_loss_of_lock: events_q.loss_of_lock
      };

  logic [CodeWordW-1:0] clamp_low;
  logic [CodeWordW-1:0] clamp_high;
  assign clamp_low  = cfg_i.code_word - (cfg_i.code_word >> CodeClampShift);
  assign clamp_high = cfg_i.code_word + (cfg_i.code_word >> CodeClampShift);

  `MRJ_ASSERT(CoreNoStartWhileBusy, start_i |-> core_q == CORE_IDLE)
  `MRJ_ASSERT(CoreInputsHeld, core_q != CORE_IDLE |-> $stable(interval_i) && $stable(cfg_i)
                              && $stable(profiles_i) && $stable(lock_cfg_i))
  `MRJ_ASSERT(CoreStateWritten, busy_o && $past(state_write_o) |-> state_i == $past(state_o))
  `MRJ_ASSERT(CoreMulHeld, active_q && micro.op == UOP_MUL |-> $stable({operand_a, mul_operand}))
  `MRJ_ASSERT(CoreCordicIdleAtEnd, core_q == CORE_END |-> !cordic_busy)
  `MRJ_ASSERT(CoreDividerIdleAtEnd, core_q == CORE_END |-> !div_busy)
  `MRJ_ASSERT(CodeWordAboveClamp, core_q == CORE_END |-> code_word >= clamp_low)
  `MRJ_ASSERT(CodeWordBelowClamp, core_q == CORE_END |-> code_word <= clamp_high)
  `MRJ_ASSERT_KNOWN(CoreDoneKnown, done_o)

endmodule
