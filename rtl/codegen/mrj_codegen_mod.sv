// Remainder by restoring division, one quotient bit a clock

`include "mrj_assert.svh"

module mrj_codegen_mod
  import mrj_pkg::*;
#(
    parameter int unsigned ValueW = ChipW + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic              abort_i,
    input  logic [ValueW-1:0] value_i,
    input  logic [ ChipW-1:0] modulus_i,
    output logic              busy_o,
    output logic [ ChipW-1:0] result_o
);

  localparam int unsigned CountW = $clog2(ValueW + 1);

  logic [ValueW-1:0] value_d, value_q;
  logic [ChipW-1:0] rest_d, rest_q;
  logic [CountW-1:0] bits_left_d, bits_left_q;
  logic [  ChipW:0] trial;
  logic [ChipW+1:0] reduced;

  assign trial   = {rest_q, value_q[ValueW-1]};
  assign reduced = {1'b0, trial} - {2'b00, modulus_i};

  always_comb begin
    value_d     = value_q;
    rest_d      = rest_q;
    bits_left_d = bits_left_q;
    if (start_i) begin
      value_d     = value_i;
      rest_d      = '0;
      bits_left_d = CountW'(ValueW);
    end else if (bits_left_q != '0) begin
      value_d     = value_q << 1;
      rest_d      = reduced[ChipW+1] ? trial[ChipW-1:0] : reduced[ChipW-1:0];
      bits_left_d = bits_left_q - 1'b1;
    end
    if (abort_i) begin
      bits_left_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q     <= '0;
      rest_q      <= '0;
      bits_left_q <= '0;
    end else begin
      value_q     <= value_d;
      rest_q      <= rest_d;
      bits_left_q <= bits_left_d;
    end
  end

  assign busy_o   = bits_left_q != '0;
  assign result_o = rest_q;

  `MRJ_ASSERT(RestBelowModulus, busy_o && modulus_i != '0 |-> rest_q < modulus_i)

endmodule
