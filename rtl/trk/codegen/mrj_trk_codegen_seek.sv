// Seek of an LFSR channel to its start chip
//
// The two registers of the acquisition engine's code source step from chip 0
// at one chip a clock, and the last seven chips enter the window. The seek
// stops with the window two chips before the start chip and the registers at
// the chip after the window, which is the state of the channel's first visit.
// A start chip below two reaches back into the end of the code, so the seek
// then runs through almost the whole period.

`include "mrj_assert.svh"

module mrj_trk_codegen_seek
  import mrj_trk_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  trk_seek_req_t    req_i,
    input  logic             abort_i,
    output logic             result_valid_o,
    input  logic             result_ready_i,
    output trk_seek_result_t result_o
);

  typedef enum logic [1:0] {
    SEEK_IDLE,
    SEEK_LOAD,
    SEEK_RUN,
    SEEK_DONE
  } seek_state_e;

  seek_state_e state_q, state_d;

  // Request, held for the whole seek
  trk_seek_req_t req_q;

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      req_q <= req_i;
    end
  end

  // Registers of the pair
  logic load;
  logic advance;
  logic wrap;
  logic [ChipW-1:0] a_state, a_count, b_state, b_count;
  logic a_chip, b_chip;

  mrj_codegen_lfsr u_lfsr_a (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (mrj_pkg::lfsr_cfg_t'(req_q.code.a)),
      .start_i        (load),
      .advance_i      (advance),
      .wrap_i         (wrap),
      .restore_i      (1'b0),
      .restore_state_i('0),
      .restore_count_i('0),
      .state_o        (a_state),
      .count_o        (a_count),
      .chip_o         (a_chip)
  );

  mrj_codegen_lfsr u_lfsr_b (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (mrj_pkg::lfsr_cfg_t'(req_q.code.b)),
      .start_i        (load),
      .advance_i      (advance),
      .wrap_i         (wrap),
      .restore_i      (1'b0),
      .restore_state_i('0),
      .restore_count_i('0),
      .state_o        (b_state),
      .count_o        (b_count),
      .chip_o         (b_chip)
  );

  // Chip index, window and the steps left
  logic [ChipW-1:0] index_q, last_q;
  logic [SeekCountW-1:0] left_q;
  trk_chip_window_t window_q;

  assign wrap = index_q == last_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      index_q <= '0;
      last_q  <= req_q.code.code_len - 1'b1;
      if (req_q.start_chip >= ChipW'(SeekHistory)) begin
        left_q <= SeekCountW'(req_q.start_chip) - SeekCountW'(SeekHistory) + SeekCountW'(WindowChips);
      end else begin
        left_q <= SeekCountW'(req_q.start_chip) + SeekCountW'(req_q.code.code_len)
            - SeekCountW'(SeekHistory) + SeekCountW'(WindowChips);
      end
    end else if (advance) begin
      index_q  <= wrap ? '0 : index_q + 1'b1;
      left_q   <= left_q - 1'b1;
      window_q <= {a_chip ^ b_chip, window_q[WindowChips-1:1]};
    end
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    load    = 1'b0;
    advance = 1'b0;
    unique case (state_q)
      SEEK_IDLE: begin
        if (req_valid_i) begin
          state_d = SEEK_LOAD;
        end
      end
      SEEK_LOAD: begin
        load    = 1'b1;
        state_d = SEEK_RUN;
      end
      SEEK_RUN: begin
        advance = 1'b1;
        if (left_q == SeekCountW'(1)) begin
          state_d = SEEK_DONE;
        end
      end
      SEEK_DONE: begin
        if (result_ready_i) begin
          state_d = SEEK_IDLE;
        end
      end
      default: state_d = SEEK_IDLE;
    endcase
    if (abort_i) begin
      state_d = SEEK_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEEK_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign req_ready_o    = state_q == SEEK_IDLE && !abort_i;
  assign result_valid_o = state_q == SEEK_DONE;

  always_comb begin
    result_o = '{
        channel: req_q.channel,
        tag: req_q.tag,
        state: '{
            regs: '{
                a_state: a_state,
                a_count: a_count,
                b_state: b_state,
                b_count: b_count,
                index: index_q
            },
            window: window_q
        }
    };
  end

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, {req_valid_i, abort_i, result_valid_o})
  `MRJ_ASSERT_KNOWN(ResultKnown, result_valid_o ? result_o : '0)
  `MRJ_ASSERT(StartInCode, req_valid_i && req_ready_o |-> req_i.start_chip < req_i.code.code_len)
  `MRJ_ASSERT(CodeLongEnough,
              req_valid_i && req_ready_o |-> req_i.code.code_len >= ChipW'(MinCodeLen))
  `MRJ_ASSERT_STABLE(ResultStable, result_valid_o, result_ready_i || abort_i, result_o)

endmodule
