// Vectoring CORDIC of the loops, one iteration a clock.
//
// We fold the left half-plane onto the right, normalize the larger input to
// bit 28 and run sixteen rotations toward the x axis, so the angle comes out in
// 2^-20 cycle and the magnitude carries the CORDIC gain of about 1.6468. A
// result takes 18 clocks from start to done, or 2 for a zero input. The angles
// and the magnitude are read off the rotation registers and are valid only in
// the done cycle.

`include "mrj_assert.svh"

module mrj_trk_loops_cordic
  import mrj_trk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic signed [CordicInW-1:0] x_i,
    input  logic signed [CordicInW-1:0] y_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic signed [   AngleW-1:0] theta2_o,
    output logic signed [   AngleW-1:0] theta4_o,
    output logic        [     MagW-1:0] magnitude_o,
    output logic signed [    NormW-1:0] xn_o,
    output logic signed [    NormW-1:0] yn_o
);

  typedef enum logic [1:0] {
    CORDIC_IDLE,
    CORDIC_NORM,
    CORDIC_ROTATE,
    CORDIC_FINISH
  } cordic_state_e;

  localparam int unsigned NormTop = CordicInW - 1;

  // Angle table, round(2^20 atan(2^-i) / 2 pi)
  localparam logic [CordicAngleW-1:0] AngleTable[CordicIters] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  cordic_state_e state_q, state_d;
  logic signed [CordicW-1:0] x_q, x_d;
  logic signed [CordicW-1:0] y_q, y_d;
  logic signed [CordicW-1:0] z_q, z_d;
  logic [CordicStepW-1:0] step_q;
  logic [CordicShiftW-1:0] shift_q;
  logic half_q;
  logic zero_q;
  logic done_q;
  logic signed [NormW-1:0] xn_q;
  logic signed [NormW-1:0] yn_q;

  logic signed [CordicInW-1:0] x_fold;
  logic signed [CordicInW-1:0] y_fold;
  logic signed [CordicInW-1:0] x_in;
  logic signed [CordicInW-1:0] y_in;
  logic [CordicInW-1:0] x_abs;
  logic [CordicInW-1:0] y_abs;
  logic [CordicInW-1:0] largest;
  logic [CordicShiftW-1:0] shift;
  logic signed [NormW-1:0] x_norm;
  logic signed [NormW-1:0] y_norm;
  logic signed [CordicW-1:0] x_step;
  logic signed [CordicW-1:0] y_step;
  logic signed [CordicW-1:0] angle;
  logic signed [AngleW-1:0] z_round;
  logic [MagW-1:0] x_round;
  logic zero_input;

  // Fold at start, normalize in the next clock
  assign x_fold = x_i[CordicInW-1] ? -x_i : x_i;
  assign y_fold = x_i[CordicInW-1] ? -y_i : y_i;
  assign x_in = CordicInW'(x_q);
  assign y_in = CordicInW'(y_q);
  assign zero_input = (x_in == '0) && (y_in == '0);
  assign x_abs = x_in;
  assign y_abs = y_in[CordicInW-1] ? -y_in : y_in;
  assign largest = (x_abs > y_abs) ? x_abs : y_abs;

  always_comb begin
    shift = '0;
    for (int bit_index = 0; bit_index < NormTop; bit_index++) begin
      if (largest[bit_index]) begin
        shift = CordicShiftW'(NormTop - bit_index);
      end
    end
  end

  assign x_norm  = NormW'(x_in) <<< shift;
  assign y_norm  = NormW'(y_in) <<< shift;

  // One rotation
  assign x_step  = x_q >>> step_q;
  assign y_step  = y_q >>> step_q;
  assign angle   = CordicW'(AngleTable[step_q]);

  // Outputs: rshr(z, 4) and rshr(x, k)
  assign z_round = AngleW'((z_q + CordicW'(8)) >>> 4);
  assign x_round = MagW'(((x_q >> (shift_q - 1'b1)) + 1'b1) >> 1);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CORDIC_IDLE: begin
        if (start_i) begin
          state_d = CORDIC_NORM;
        end
      end
      CORDIC_NORM: begin
        state_d = zero_input ? CORDIC_FINISH : CORDIC_ROTATE;
      end
      CORDIC_ROTATE: begin
        if (step_q == CordicStepW'(CordicIters - 1)) begin
          state_d = CORDIC_FINISH;
        end
      end
      default: begin
        state_d = CORDIC_IDLE;
      end
    endcase
  end

  // The rotation comes last in the select, being the latest input
  always_comb begin
    if (state_q == CORDIC_ROTATE) begin
      if (!y_q[CordicW-1]) begin
        x_d = x_q + y_step;
        y_d = y_q - x_step;
        z_d = z_q + angle;
      end else begin
        x_d = x_q - y_step;
        y_d = y_q + x_step;
        z_d = z_q - angle;
      end
    end else if (state_q == CORDIC_NORM) begin
      x_d = CordicW'(x_norm);
      y_d = CordicW'(y_norm);
      z_d = '0;
    end else if (state_q == CORDIC_IDLE && start_i) begin
      x_d = CordicW'(x_fold);
      y_d = CordicW'(y_fold);
      z_d = z_q;
    end else begin
      x_d = x_q;
      y_d = y_q;
      z_d = z_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CORDIC_IDLE;
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
      step_q <= '0;
      shift_q <= '0;
      half_q <= 1'b0;
      zero_q <= 1'b0;
      done_q <= 1'b0;
      xn_q <= '0;
      yn_q <= '0;
    end else begin
      state_q <= state_d;
      x_q <= x_d;
      y_q <= y_d;
      z_q <= z_d;
      done_q <= state_q == CORDIC_FINISH;
      if (state_q == CORDIC_IDLE && start_i) begin
        half_q <= x_i[CordicInW-1];
      end
      if (state_q == CORDIC_NORM) begin
        step_q <= '0;
        shift_q <= shift;
        zero_q <= zero_input;
        xn_q <= zero_input ? '0 : x_norm;
        yn_q <= zero_input ? '0 : y_norm;
      end
      if (state_q == CORDIC_ROTATE) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Results, from registers that hold still from FINISH to the end of done
  assign theta2_o = zero_q ? '0 : z_round;
  assign theta4_o = zero_q ? '0 : z_round + {half_q, {(AngleW - 1) {1'b0}}};
  assign magnitude_o = zero_q ? '0 : x_round;

  assign busy_o = state_q != CORDIC_IDLE;
  assign done_o = done_q;
  assign xn_o = xn_q;
  assign yn_o = yn_q;

  `MRJ_ASSERT(CordicNoStartWhileBusy, start_i |-> state_q == CORDIC_IDLE)
  `MRJ_ASSERT(
      CordicInputInRange,
      start_i |-> (x_i != {1'b1, {(CordicInW - 1) {1'b0}}}) && (y_i != {1'b1, {(CordicInW - 1) {1'b0}}}))
  `MRJ_ASSERT(CordicNoOverflow, state_q == CORDIC_ROTATE |-> (x_q[CordicW-1] == 1'b0))
  `MRJ_ASSERT(CordicResultHeld, done_o |-> $stable(x_q) && $stable(z_q) && $stable(shift_q))
  `MRJ_ASSERT_KNOWN(CordicDoneKnown, done_o)

endmodule
