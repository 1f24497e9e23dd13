// Base-2 logarithm of the C/N0 estimate in units of 1/64

`include "mrj_assert.svh"

module mrj_trk_loops_log
  import mrj_trk_pkg::*;
(
    input  logic signed [AluW-1:0] value_i,
    output logic        [LogW-1:0] log_o
);

  // Base-2 logarithm in 1/64, round(64 log2(1 + f/64))
  localparam logic [5:0] LogTable[64] = '{
      6'd0,
      6'd1,
      6'd3,
      6'd4,
      6'd6,
      6'd7,
      6'd8,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd15,
      6'd16,
      6'd17,
      6'd18,
      6'd19,
      6'd21,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26,
      6'd27,
      6'd28,
      6'd29,
      6'd30,
      6'd31,
      6'd32,
      6'd34,
      6'd35,
      6'd35,
      6'd36,
      6'd37,
      6'd38,
      6'd39,
      6'd40,
      6'd41,
      6'd42,
      6'd43,
      6'd44,
      6'd45,
      6'd46,
      6'd47,
      6'd47,
      6'd48,
      6'd49,
      6'd50,
      6'd51,
      6'd52,
      6'd52,
      6'd53,
      6'd54,
      6'd55,
      6'd56,
      6'd56,
      6'd57,
      6'd58,
      6'd59,
      6'd60,
      6'd60,
      6'd61,
      6'd62,
      6'd63,
      6'd63
  };

  // 64 p plus the table entry of the six bits below the leading one, and 0
  // for a value below 1, which the estimate never uses
  always_comb begin
    logic [5:0] aligned;
    logic [LogW-1:0] position;
    position = '0;
    for (int bit_index = 1; bit_index < AluW - 1; bit_index++) begin
      if (value_i[bit_index]) begin
        position = LogW'(bit_index);
      end
    end
    aligned = 6'({value_i, 6'b0} >> position);
    log_o   = '0;
    if (!value_i[AluW-1]) begin
      log_o = (position << 6) + LogW'(LogTable[aligned]);
    end
  end

  // No clock reaches this logic, so we check it with deferred immediate
  // assertions that skip an unknown input.
`ifdef MRJ_ASSERTIONS_ON
  LogKnown :
  assert final ($isunknown(value_i) || !$isunknown(log_o))
  else $error("%m: LogKnown failed");
`endif

endmodule
