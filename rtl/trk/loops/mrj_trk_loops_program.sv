// Micro-program of the loop ALU, one step a program address

`include "mrj_assert.svh"

module mrj_trk_loops_program
  import mrj_trk_pkg::*;
#(
    parameter int unsigned PcW = 7
) (
    input  logic     [PcW-1:0] pc_i,
    output trk_uop_t           uop_o
);

  function automatic trk_uop_t uop(trk_uop_e op, trk_when_e when, trk_dst_e dst, trk_src_e a,
                                   trk_src_e b);
    trk_uop_t word;
    word = '{
        op: op,
        when: when,
        dst: dst,
        a: a,
        b: b,
        mul: MUL_SAME,
        coef: COEF_KP0,
        amount: AMT_COEF
    };
    return word;
  endfunction

  function automatic trk_uop_t mul(trk_when_e when, trk_dst_e dst, trk_src_e a,
                                   trk_mul_src_e source, trk_coef_e coef);
    trk_uop_t word;
    word = uop(UOP_MUL, when, dst, a, SRC_ZERO);
    word.mul = source;
    word.coef = coef;
    return word;
  endfunction

  function automatic trk_uop_t shr(trk_uop_e op, trk_when_e when, trk_dst_e dst, trk_src_e a,
                                   trk_amount_e amount, trk_coef_e coef);
    trk_uop_t word;
    word = uop(op, when, dst, a, SRC_ZERO);
    word.amount = amount;
    word.coef = coef;
    return word;
  endfunction

  always_comb begin
    unique case (pc_i)
      // C/N0 sums
      7'd0: uop_o = uop(UOP_ADD, WHEN_CN0, DST_SA, SRC_SA, SRC_I_ABS);
      7'd1: uop_o = uop(UOP_ADD, WHEN_CN0, DST_SQ, SRC_SQ, SRC_Q_SIGN);
      7'd2: uop_o = mul(WHEN_CN0, DST_T0, SRC_I_ABS, MUL_SAME, COEF_KP0);
      7'd3: uop_o = mul(WHEN_CN0, DST_T1, SRC_Q_ABS, MUL_SAME, COEF_KP0);
      7'd4: uop_o = uop(UOP_ADD, WHEN_CN0, DST_T0, SRC_T0, SRC_T1);
      7'd5: uop_o = uop(UOP_ADD, WHEN_CN0, DST_SW, SRC_SW, SRC_T0);

      // C/N0 estimate: num in T1, den in T0, T2 the unclamped value
      7'd6:  uop_o = mul(WHEN_ESTIMATE, DST_T0, SRC_SA, MUL_SAME, COEF_KP0);
      7'd7:  uop_o = mul(WHEN_ESTIMATE, DST_T1, SRC_SQ_ABS, MUL_SAME, COEF_KP0);
      7'd8:  uop_o = uop(UOP_ADD, WHEN_ESTIMATE, DST_T0, SRC_T0, SRC_T1);
      7'd9:  uop_o = uop(UOP_SUB, WHEN_ESTIMATE, DST_NUM, SRC_T0, SRC_SW);
      7'd10: uop_o = uop(UOP_SUB, WHEN_ESTIMATE, DST_DEN, SRC_SW_K, SRC_T0);
      7'd11: uop_o = uop(UOP_LG, WHEN_ESTIMATE, DST_T2, SRC_T1, SRC_ZERO);
      7'd12: uop_o = uop(UOP_LG, WHEN_ESTIMATE, DST_T0, SRC_T0, SRC_ZERO);
      7'd13: uop_o = uop(UOP_SUB, WHEN_ESTIMATE, DST_T2, SRC_T2, SRC_T0);
      7'd14: uop_o = mul(WHEN_ESTIMATE, DST_T2, SRC_T2, MUL_CN0_SCALE, COEF_KP0);
      7'd15: uop_o = mul(WHEN_ESTIMATE, DST_T0, SRC_EPOCHS, MUL_EPOCH_MS, COEF_KP0);
      7'd16: uop_o = uop(UOP_LG, WHEN_ESTIMATE, DST_T0, SRC_T0, SRC_ZERO);
      7'd17: uop_o = mul(WHEN_ESTIMATE, DST_T0, SRC_T0, MUL_CN0_SCALE, COEF_KP0);
      7'd18: uop_o = shr(UOP_RSHR, WHEN_ESTIMATE, DST_T0, SRC_T0, AMT_16, COEF_KP0);
      7'd19: uop_o = shr(UOP_RSHR, WHEN_ESTIMATE, DST_T2, SRC_T2, AMT_16, COEF_KP0);
      7'd20: uop_o = uop(UOP_SUB, WHEN_ESTIMATE, DST_T2, SRC_T2, SRC_T0);
      7'd21: uop_o = uop(UOP_ADD, WHEN_ESTIMATE, DST_T2, SRC_T2, SRC_CN0_OFFSET);

      // Lock value and PL
      7'd22: uop_o = uop(UOP_WAIT_P, WHEN_ALWAYS, DST_NONE, SRC_ZERO, SRC_ZERO);
      7'd23: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_LOCK_A, MUL_SAME, COEF_KP0);
      7'd24: uop_o = mul(WHEN_ALWAYS, DST_T1, SRC_LOCK_B_ABS, MUL_SAME, COEF_KP0);
      7'd25: uop_o = uop(UOP_SUB, WHEN_ALWAYS, DST_T1, SRC_T0, SRC_T1);
      7'd26: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T0, SRC_T0, SRC_T0);
      7'd27: uop_o = uop(UOP_SUB, WHEN_ALWAYS, DST_T0, SRC_T0, SRC_T1);
      7'd28: uop_o = uop(UOP_DIV, WHEN_ALWAYS, DST_LOCK, SRC_T1, SRC_T0);
      7'd29: uop_o = uop(UOP_SUB, WHEN_ALWAYS, DST_T0, SRC_LOCK, SRC_PL);
      7'd30: uop_o = shr(UOP_RSHR, WHEN_ALWAYS, DST_T0, SRC_T0, AMT_PL, COEF_KP0);
      7'd31: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_PL, SRC_PL, SRC_T0);

      // Code error
      7'd32: uop_o = uop(UOP_WAIT_EL, WHEN_ALWAYS, DST_NONE, SRC_ZERO, SRC_ZERO);
      7'd33: uop_o = uop(UOP_SUB, WHEN_ALWAYS, DST_T0, SRC_ME, SRC_ML);
      7'd34: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T1, SRC_ME, SRC_ML);
      7'd35: uop_o = uop(UOP_DIV, WHEN_ALWAYS, DST_CODE, SRC_T0, SRC_T1);

      // Carrier loop, F2
      7'd36: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_EP, MUL_MANT, COEF_KP2);
      7'd37: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T0, SRC_T0, AMT_COEF, COEF_KP2);
      7'd38: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_T0, MUL_EPOCHS, COEF_KP0);
      7'd39: uop_o = mul(WHEN_ALWAYS, DST_T1, SRC_EF, MUL_MANT, COEF_KF2);
      7'd40: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T1, SRC_T1, AMT_COEF, COEF_KF2);
      7'd41: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T0, SRC_T0, SRC_T1);
      7'd42: uop_o = uop(UOP_SAT, WHEN_ALWAYS, DST_F2, SRC_F2, SRC_T0);

      // Carrier loop, F1
      7'd43: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_F2, MUL_EPOCHS, COEF_KP0);
      7'd44: uop_o = mul(WHEN_ALWAYS, DST_T1, SRC_EP, MUL_MANT, COEF_KP1);
      7'd45: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T1, SRC_T1, AMT_COEF, COEF_KP1);
      7'd46: uop_o = mul(WHEN_ALWAYS, DST_T1, SRC_T1, MUL_EPOCHS, COEF_KP0);
      7'd47: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T0, SRC_T0, SRC_T1);
      7'd48: uop_o = mul(WHEN_ALWAYS, DST_T1, SRC_EF, MUL_MANT, COEF_KF1);
      7'd49: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T1, SRC_T1, AMT_COEF, COEF_KF1);
      7'd50: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T0, SRC_T0, SRC_T1);
      7'd51: uop_o = uop(UOP_SAT, WHEN_ALWAYS, DST_F1, SRC_F1, SRC_T0);

      // Carrier word step
      7'd52: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_EP, MUL_MANT, COEF_KP0);
      7'd53: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T0, SRC_T0, AMT_COEF, COEF_KP0);
      7'd54: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T0, SRC_F1, SRC_T0);
      7'd55: uop_o = shr(UOP_RSHR, WHEN_ALWAYS, DST_DW, SRC_T0, AMT_32, COEF_KP0);

      // Code loop
      7'd56: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_CODE, MUL_MANT, COEF_KC1);
      7'd57: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T0, SRC_T0, AMT_COEF, COEF_KC1);
      7'd58: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_T0, MUL_EPOCHS, COEF_KP0);
      7'd59: uop_o = uop(UOP_SAT, WHEN_ALWAYS, DST_C2, SRC_C2, SRC_T0);
      7'd60: uop_o = mul(WHEN_ALWAYS, DST_T0, SRC_DW, MUL_AID, COEF_KP0);
      7'd61: uop_o = shr(UOP_RSHR, WHEN_ALWAYS, DST_T0, SRC_T0, AMT_32, COEF_KP0);
      7'd62: uop_o = mul(WHEN_ALWAYS, DST_T1, SRC_CODE, MUL_MANT, COEF_KC0);
      7'd63: uop_o = shr(UOP_MULK, WHEN_ALWAYS, DST_T1, SRC_T1, AMT_COEF, COEF_KC0);
      7'd64: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_T1, SRC_C2, SRC_T1);
      7'd65: uop_o = shr(UOP_RSHR, WHEN_ALWAYS, DST_T1, SRC_T1, AMT_32, COEF_KP0);
      7'd66: uop_o = uop(UOP_ADD, WHEN_ALWAYS, DST_WORD, SRC_T0, SRC_T1);

      7'd67:   uop_o = uop(UOP_WAIT_ALL, WHEN_ALWAYS, DST_NONE, SRC_ZERO, SRC_ZERO);
      default: uop_o = uop(UOP_END, WHEN_ALWAYS, DST_NONE, SRC_ZERO, SRC_ZERO);
    endcase
  end

`ifdef MRJ_ASSERTIONS_ON
  StepKnown :
  assert final ($isunknown(pc_i) || !$isunknown(uop_o))
  else $error("%m: StepKnown failed");
`endif

endmodule
