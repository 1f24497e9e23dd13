// Noise mean and detection decision at the end of a job.
// The mean comes from the serial divider, then both threshold products are formed
// by shift and add over the 16 threshold bits, so no wide multiplier is needed.
// The noise product is accumulated in two halves, and the carry out of the lower half
// is added to the upper half a cycle later, so the multiply takes one extra step.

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
  localparam int unsigned BitCountW = $clog2(ThreshW + 2);
  localparam int unsigned ProductW = NoiseW + ThreshW;
  localparam int unsigned RatioW = CellW + ThreshW;
  localparam int unsigned SumLowW = SumW / 2;
  localparam int unsigned CountLowW = CountW / 2;
  localparam int unsigned PnLowW = ProductW / 2;
  localparam int unsigned MultiplySteps = ThreshW + 1;

  typedef enum logic [1:0] {
    Idle,
    Load,
    Divide,
    Multiply
  } phase_e;

  phase_e                        phase_q;
  logic   [         SumLowW-1:0] sum_low_q;
  logic   [    SumW-SumLowW-1:0] sum_high_q;
  logic                          sum_borrow_q;
  logic   [       CountLowW-1:0] count_low_q;
  logic   [CountW-CountLowW-1:0] count_high_q;
  logic                          count_borrow_q;
  logic   [           SumLowW:0] sum_low;
  logic   [         CountLowW:0] count_low;
  logic   [            NumW-1:0] numerator;
  logic   [          CountW-1:0] denominator;
  logic                          div_start;
  logic                          div_busy;
  logic   [          NoiseW-1:0] quotient;
  logic   [       BitCountW-1:0] step_q;
  logic   [         ThreshW-1:0] pn_bits_q;
  logic   [         ThreshW-1:0] ratio_bits_q;
  logic   [        ProductW-1:0] noise_term_q;
  logic   [          RatioW-1:0] second_term_q;
  logic   [        ProductW-1:0] pn_addend;
  logic   [            PnLowW:0] pn_low;
  logic   [ ProductW-PnLowW-1:0] pn_high;
  logic   [        ProductW-1:0] pn_product_q;
  logic                          pn_carry_q;
  logic   [          RatioW-1:0] ratio_product_q;
  logic                          done_q;
  logic   [          NoiseW-1:0] noise_q;
  logic                          detected_q;
  logic                          detected;

  // Divider operands, in halves with the borrow resolved when the divider is loaded
  assign sum_low   = {1'b0, total_sum_i[SumLowW-1:0]} - {1'b0, window_sum_i[SumLowW-1:0]};
  assign count_low = {1'b0, total_count_i[CountLowW-1:0]} - {1'b0, window_count_i[CountLowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_low_q      <= '0;
      sum_high_q     <= '0;
      sum_borrow_q   <= 1'b0;
      count_low_q    <= '0;
      count_high_q   <= '0;
      count_borrow_q <= 1'b0;
    end else if (start_i) begin
      sum_low_q      <= sum_low[SumLowW-1:0];
      sum_high_q     <= total_sum_i[SumW-1:SumLowW] - window_sum_i[SumW-1:SumLowW];
      sum_borrow_q   <= sum_low[SumLowW];
      count_low_q    <= count_low[CountLowW-1:0];
      count_high_q   <= total_count_i[CountW-1:CountLowW] - window_count_i[CountW-1:CountLowW];
      count_borrow_q <= count_low[CountLowW];
    end
  end

  assign numerator   = {sum_high_q - (SumW - SumLowW)'(sum_borrow_q), sum_low_q, 8'd0};
  assign denominator = {count_high_q - (CountW - CountLowW)'(count_borrow_q), count_low_q};
  assign div_start   = phase_q == Load;

  mrj_noncoh_div #(
      .NumW(NumW),
      .DenW(CountW)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (div_start),
      .numerator_i  (numerator),
      .denominator_i(denominator),
      .busy_o       (div_busy),
      .quotient_o   (quotient)
  );

  // Split noise product
  assign pn_addend = pn_bits_q[0] ? noise_term_q : '0;
  assign pn_low = {1'b0, pn_product_q[PnLowW-1:0]} + {1'b0, pn_addend[PnLowW-1:0]};
  assign pn_high = pn_product_q[ProductW-1:PnLowW] + pn_addend[ProductW-1:PnLowW] +
      (ProductW - PnLowW)'(pn_carry_q);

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
      pn_carry_q      <= 1'b0;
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
            phase_q <= Load;
          end
        end
        Load: begin
          phase_q <= Divide;
        end
        Divide: begin
          step_q          <= '0;
          pn_bits_q       <= thresh_pn_i;
          ratio_bits_q    <= thresh_12_i;
          noise_term_q    <= ProductW'(quotient);
          second_term_q   <= RatioW'(second_value_i);
          pn_product_q    <= '0;
          pn_carry_q      <= 1'b0;
          ratio_product_q <= '0;
          if (!div_busy) begin
            phase_q <= Multiply;
          end
        end
        Multiply: begin
          step_q <= step_q + 1'b1;
          pn_bits_q <= pn_bits_q >> 1;
          ratio_bits_q <= ratio_bits_q >> 1;
          noise_term_q <= noise_term_q << 1;
          second_term_q <= second_term_q << 1;
          pn_product_q <= {pn_high, pn_low[PnLowW-1:0]};
          pn_carry_q <= pn_low[PnLowW];
          if (ratio_bits_q[0]) begin
            ratio_product_q <= ratio_product_q + second_term_q;
          end
          if (step_q == BitCountW'(MultiplySteps)) begin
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
  `MRJ_ASSERT(DividerIdleOnLoad, div_start |-> !div_busy)
  `MRJ_ASSERT(DoneOnePulse, done_o |=> !done_o)

endmodule
