// Noise mean and detection decision at the end of a job.
// The mean comes from the serial divider, then both threshold products are formed
// by shift and add over the 16 threshold bits, so no wide multiplier is needed.

`include "mrj_assert.svh"

module mrj_noncoh_decide
  import mrj_pkg::*;
#(
    parameter int unsigned SumW   = 48,
    parameter int unsigned CountW = 32
) (
    input  logic               clk_i,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the reset in the assertions' disable condition as a synchronous use.
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               clear_i,
    input  logic               start_i,
    input  logic [   SumW-1:0] total_sum_i,
    input  logic [ CountW-1:0] total_count_i,
    input  logic [   SumW-1:0] window_sum_i,
    input  logic [ CountW-1:0] window_count_i,
    input  logic               first_valid_i,
    input  logic [  CellW-1:0] first_value_i,
    input  logic [  CellW-1:0] second_value_i,
    input  logic [ThreshW-1:0] thresh_pn_i,
    input  logic [ThreshW-1:0] thresh_12_i,
    output logic               done_o,
    output logic [ NoiseW-1:0] noise_o,
    output logic               detected_o
);

  localparam int unsigned NumW = SumW + 8;
  localparam int unsigned BitCountW = $clog2(ThreshW + 1);
  localparam int unsigned ProductW = NoiseW + ThreshW;
  localparam int unsigned RatioW = CellW + ThreshW;

  typedef enum logic [1:0] {
    Idle,
    Divide,
    Multiply
  } phase_e;

  phase_e                 phase_q;
  logic                   div_busy;
  logic   [   NoiseW-1:0] quotient;
  logic   [BitCountW-1:0] step_q;
  logic   [  ThreshW-1:0] pn_bits_q;
  logic   [  ThreshW-1:0] ratio_bits_q;
  logic   [ ProductW-1:0] noise_term_q;
  logic   [   RatioW-1:0] second_term_q;
  logic   [ ProductW-1:0] pn_product_q;
  logic   [   RatioW-1:0] ratio_product_q;
  logic                   done_q;
  logic   [   NoiseW-1:0] noise_q;
  logic                   detected_q;
  logic                   detected;

  mrj_noncoh_div #(
      .NumW(NumW),
      .DenW(CountW)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_i),
      .numerator_i  ({total_sum_i - window_sum_i, 8'd0}),
      .denominator_i(total_count_i - window_count_i),
      .busy_o       (div_busy),
      .quotient_o   (quotient)
  );

  // peak1 x 65536 >= Tpn x noise and peak1 x 256 >= T12 x peak2
  assign detected = first_valid_i &&
      pn_product_q <= ProductW'({first_value_i, 16'd0}) &&
      ratio_product_q <= RatioW'({first_value_i, 8'd0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= Idle;
      step_q          <= '0;
      pn_bits_q       <= '0;
      ratio_bits_q    <= '0;
      noise_term_q    <= '0;
      second_term_q   <= '0;
      pn_product_q    <= '0;
      ratio_product_q <= '0;
      done_q          <= 1'b0;
      noise_q         <= '0;
      detected_q      <= 1'b0;
    end else if (clear_i) begin
      phase_q <= Idle;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (phase_q)
        Idle: begin
          if (start_i) begin
            phase_q <= Divide;
          end
        end
        Divide: begin
          step_q          <= '0;
          pn_bits_q       <= thresh_pn_i;
          ratio_bits_q    <= thresh_12_i;
          noise_term_q    <= ProductW'(quotient);
          second_term_q   <= RatioW'(second_value_i);
          pn_product_q    <= '0;
          ratio_product_q <= '0;
          if (!div_busy) begin
            phase_q <= Multiply;
          end
        end
        Multiply: begin
          step_q        <= step_q + 1'b1;
          pn_bits_q     <= pn_bits_q >> 1;
          ratio_bits_q  <= ratio_bits_q >> 1;
          noise_term_q  <= noise_term_q << 1;
          second_term_q <= second_term_q << 1;
          if (pn_bits_q[0]) begin
            pn_product_q <= pn_product_q + noise_term_q;
          end
          if (ratio_bits_q[0]) begin
            ratio_product_q <= ratio_product_q + second_term_q;
          end
          if (step_q == BitCountW'(ThreshW)) begin
            phase_q    <= Idle;
            done_q     <= 1'b1;
            noise_q    <= quotient;
            detected_q <= detected;
          end
        end
        default: phase_q <= Idle;
      endcase
    end
  end

  assign done_o     = done_q;
  assign noise_o    = noise_q;
  assign detected_o = detected_q;

  `MRJ_ASSERT(StartWhenIdle, start_i |-> phase_q == Idle)
  `MRJ_ASSERT(DoneOnePulse, done_o |=> !done_o)

endmodule
