// Seek of a Weil or memory-code channel to its start chip
//
// The state of these codes is an index, so the seek computes it directly: the
// window base two chips before the start chip, its table index by a serial
// remainder, and the index of the second Weil stream. The two streams then
// read ahead until they are full, which is the state of the first visit.

`include "mrj_assert.svh"

module mrj_trk_codegen_direct
  import mrj_trk_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  req_valid_i,
    output logic                                                  req_ready_o,
    input  trk_stream_code_t                                      code_i,
    input  logic              [       ChipW-1:0]                  start_chip_i,
    input  logic              [       ChipW-1:0]                  prime_i,
    input  logic                                                  abort_i,
    output logic                                                  result_valid_o,
    input  logic                                                  result_ready_i,
    output trk_stream_state_t [             1:0]                  result_o,
    output logic              [             1:0]                  req_o,
    output logic              [             1:0][StreamAddrW-1:0] addr_o,
    input  logic              [             1:0]                  gnt_i,
    input  logic              [ResidueWordW-1:0]                  rdata_i
);

  localparam int unsigned WideW = ChipW + 1;
  localparam int unsigned ShiftW = $clog2(WideW);
  localparam int unsigned TrialW = WideW + ChipW;

  typedef enum logic [2:0] {
    DIRECT_IDLE,
    DIRECT_BASE,
    DIRECT_REMAINDER,
    DIRECT_SECOND,
    DIRECT_LOAD,
    DIRECT_FILL,
    DIRECT_DONE
  } direct_state_e;

  direct_state_e state_q, state_d;

  // Request, held for the whole seek
  trk_stream_code_t code_q;
  logic [ChipW-1:0] start_q;
  logic take;

  assign req_ready_o = state_q == DIRECT_IDLE && !abort_i;
  assign take        = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i) begin
    if (take) begin
      code_q  <= code_i;
      start_q <= start_chip_i;
    end
  end

  // Window base and its table index
  logic [ChipW-1:0] base_q;
  logic [WideW-1:0] value_q;
  logic [ShiftW-1:0] shift_q;
  logic [ChipW-1:0] second_q;
  logic [WideW-1:0] region_first;
  logic [TrialW-1:0] divisor;
  logic [WideW-1:0] second_sum;
  logic last_shift;
  logic [WideW-1:0] first_value;

  assign region_first = WideW'(code_q.weil_pos) - 1'b1;
  assign divisor      = TrialW'(prime_i) << shift_q;
  assign second_sum   = WideW'(value_q) + WideW'(code_q.weil_index);
  assign last_shift   = shift_q == '0;

  always_comb begin
    if (code_q.weil_mode == TRK_WEIL_TRUNCATE) begin
      first_value = WideW'(base_q) + region_first;
    end else if (WideW'(base_q) < region_first) begin
      first_value = WideW'(base_q);
    end else if (WideW'(base_q) < region_first + WideW'(InsertChips)) begin
      first_value = '0;
    end else begin
      first_value = WideW'(base_q) - WideW'(InsertChips);
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      DIRECT_BASE: begin
        if (start_q >= ChipW'(SeekHistory)) begin
          base_q <= start_q - ChipW'(SeekHistory);
        end else begin
          base_q <= start_q + code_q.code_len - ChipW'(SeekHistory);
        end
      end
      DIRECT_REMAINDER: begin
        // Index of the base chip, then its remainder modulo the prime. An index
        // below twice the prime, which every listed signal has, needs only the
        // last step.
        if (shift_q == ShiftW'(WideW - 1)) begin
          value_q <= first_value;
          shift_q <= TrialW'(first_value) < (TrialW'(prime_i) << 1) ? '0 : shift_q - 1'b1;
        end else begin
          if (TrialW'(value_q) >= divisor) begin
            value_q <= value_q - WideW'(divisor);
          end
          shift_q <= shift_q - 1'b1;
        end
      end
      DIRECT_SECOND: begin
        second_q <= second_sum >= WideW'(prime_i) ? ChipW'(second_sum - WideW'(prime_i))
                                                  : ChipW'(second_sum);
      end
      default: shift_q <= ShiftW'(WideW - 1);
    endcase
  end

  // Streams
  logic load;
  logic fill;
  logic [1:0] full;
  trk_stream_state_t [1:0] load_state;
  trk_stream_state_t [1:0] stream_state;
  logic [1:0][StreamChips-1:0] unused_chips;

  // An abort holds back the streams' reads in its own cycle
  assign load = state_q == DIRECT_LOAD;
  assign fill = state_q == DIRECT_FILL && !abort_i;

  always_comb begin
    load_state = '0;
    load_state[0].chip = base_q;
    load_state[0].index = code_q.weil ? ChipW'(value_q) : '0;
    load_state[1].chip = base_q;
    load_state[1].index = code_q.weil ? second_q : '0;
  end

  // The second stream reads only for Weil codes
  for (genvar stream = 0; stream < 2; stream++) begin : g_stream
    mrj_trk_codegen_stream #(
        .Second(stream == 1)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .code_i      (code_q),
        .prime_i     (prime_i),
        .load_i      (load),
        .load_state_i(load_state[stream]),
        .fill_i      (fill && (stream == 0 || code_q.weil)),
        .window_i    (1'b0),
        .step_i      ('0),
        .req_o       (req_o[stream]),
        .addr_o      (addr_o[stream]),
        .gnt_i       (gnt_i[stream]),
        .rdata_i     (rdata_i),
        .chips_o     (unused_chips[stream]),
        .full_o      (full[stream]),
        .state_o     (stream_state[stream])
    );
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DIRECT_IDLE: begin
        if (take) begin
          state_d = DIRECT_BASE;
        end
      end
      DIRECT_BASE: begin
        state_d = code_q.weil ? DIRECT_REMAINDER : DIRECT_SECOND;
      end
      DIRECT_REMAINDER: begin
        if (last_shift) begin
          state_d = DIRECT_SECOND;
        end
      end
      DIRECT_SECOND: state_d = DIRECT_LOAD;
      DIRECT_LOAD: state_d = DIRECT_FILL;
      DIRECT_FILL: begin
        if (full[0] && (full[1] || !code_q.weil)) begin
          state_d = DIRECT_DONE;
        end
      end
      DIRECT_DONE: begin
        if (result_ready_i) begin
          state_d = DIRECT_IDLE;
        end
      end
      default: state_d = DIRECT_IDLE;
    endcase
    if (abort_i) begin
      state_d = DIRECT_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIRECT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign result_valid_o = state_q == DIRECT_DONE;
  assign result_o       = stream_state;

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, {req_valid_i, abort_i, result_valid_o})
  `MRJ_ASSERT(StartInCode, take |-> start_chip_i < code_i.code_len)
  `MRJ_ASSERT(PrimeKnown, state_q != DIRECT_IDLE && code_q.weil |-> prime_i >= ChipW'(3))
  `MRJ_ASSERT(RemainderBelowPrime,
              state_q == DIRECT_SECOND && code_q.weil |-> value_q < WideW'(prime_i))
  `MRJ_ASSERT_STABLE(ResultStable, result_valid_o, result_ready_i || abort_i, result_o)
  `MRJ_ASSERT(NoReadInAbort, abort_i |-> req_o == '0)
  `MRJ_COVER(BaseWraps, state_q == DIRECT_BASE && start_q < ChipW'(SeekHistory))
  `MRJ_COVER(AbortInFill, abort_i && state_q == DIRECT_FILL)

endmodule
