// Bin helpers shared by the noncoherent stage's modules

package mrj_noncoh_pkg;
  import mrj_pkg::*;

  // Output position to bin index and back, in log2 N bits
  function automatic logic [FftPosW-1:0] bit_reverse(input logic [FftPosW-1:0] value,
                                                     input fft_size_e size);
    logic [FftPosW-1:0] reversed;
    for (int i = 0; i < FftPosW; i++) begin
      reversed[i] = value[FftPosW-1-i];
    end
    case (size)
      FFT_16:  return {2'b0, reversed[FftPosW-1:2]};
      FFT_32:  return {1'b0, reversed[FftPosW-1:1]};
      default: return reversed;
    endcase
  endfunction

  // Kept bins of a block: none in the lower guard point, bin -N/2 in the upper one
  function automatic logic bin_kept(
      input logic [FftPosW-1:0] beta, input logic guard_low, input logic guard_high,
      input logic tiled, input logic [FftPosW:0] points, input logic [FftPosW-1:0] half_step,
      input logic [FftPosW:0] upper_start);
    if (guard_low) begin
      return 1'b0;
    end else if (guard_high) begin
      return {1'b0, beta} == (points >> 1);
    end else if (tiled) begin
      return 1'b1;
    end
    return beta < half_step || {1'b0, beta} >= upper_start;
  endfunction

endpackage
