// Window read around a new first peak.
// After the block, every kept cell within W branches and F bins of the peak is read
// back from the noncoherent RAM, one a cycle, and summed. The bins are walked in
// index order and mapped to output positions, so only the window itself is read.

`include "mrj_assert.svh"

module mrj_noncoh_window
  import mrj_pkg::*;
  import mrj_noncoh_pkg::*;
#(
    parameter int unsigned SumW   = 48,
    parameter int unsigned CountW = 32
) (
    input  logic                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the reset in the assertions' disable condition as a synchronous use.
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         flush_i,
    input  logic                         load_i,
    input  logic                         read_i,
    input  logic      [     BranchW-1:0] peak_branch_i,
    input  logic      [     FftPosW-1:0] peak_index_i,
    input  logic      [             7:0] excl_phase_i,
    input  logic      [             5:0] excl_bin_i,
    input  fft_size_e                    fft_size_i,
    input  logic      [       FftPosW:0] points_i,
    input  logic      [     FftPosW-1:0] point_mask_i,
    input  logic      [BranchCountW-1:0] valid_branches_i,
    input  logic                         guard_low_i,
    input  logic                         guard_high_i,
    input  logic                         tiled_i,
    input  logic      [     FftPosW-1:0] half_step_i,
    input  logic      [       FftPosW:0] upper_start_i,
    input  logic      [     2*CellW-1:0] read_data_i,
    output logic      [     NcAddrW-1:0] addr_o,
    output logic                         last_o,
    output logic                         busy_o,
    output logic      [        SumW-1:0] sum_o,
    output logic      [      CountW-1:0] count_o
);

  localparam int unsigned SpanW = FftPosW + 1;
  localparam int unsigned LimitW = ((BranchW > 8) ? BranchW : 8) + 2;

  logic [BranchW-1:0] branch_q;
  logic [BranchW-1:0] branch_last_q;
  logic [FftPosW-1:0] beta_q;
  logic [FftPosW-1:0] beta_first_q;
  logic [  SpanW-1:0] step_q;
  logic [  SpanW-1:0] span_q;
  logic               issued_q;
  logic               half_q;
  logic               kept_q;
  logic               add_q;
  logic               add_half_q;
  logic [   SumW-1:0] sum_q;
  logic [ CountW-1:0] count_q;

  logic [FftPosW-1:0] pos;
  logic [FftPosW-1:0] beta_start;
  logic [ LimitW-1:0] low;
  logic [ LimitW-1:0] high;
  logic [ LimitW-1:0] valid_last;
  logic [  FftPosW:0] span;
  logic [  CellW-1:0] value;
  logic               row_end;

  // Limits around the peak, clipped to the valid branches
  always_comb begin
    low = LimitW'(peak_branch_i) - LimitW'(excl_phase_i);
    high = LimitW'(peak_branch_i) + LimitW'(excl_phase_i);
    valid_last = LimitW'(valid_branches_i) - 1'b1;
    span       = ({1'b0, excl_bin_i, 1'b1} >= {1'b0, points_i}) ? points_i :
        (FftPosW + 1)'({excl_bin_i, 1'b1});
    beta_start = (peak_index_i - excl_bin_i) & point_mask_i;
    pos = bit_reverse(beta_q, fft_size_i);
    row_end = step_q == span_q - 1'b1;
    value = add_half_q ? read_data_i[CellW+:CellW] : read_data_i[CellW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_q      <= '0;
      branch_last_q <= '0;
      beta_q        <= '0;
      beta_first_q  <= '0;
      step_q        <= '0;
      span_q        <= '0;
      issued_q      <= 1'b0;
      half_q        <= 1'b0;
      kept_q        <= 1'b0;
      add_q         <= 1'b0;
      add_half_q    <= 1'b0;
      sum_q         <= '0;
      count_q       <= '0;
    end else begin
      issued_q <= read_i && !flush_i;
      half_q <= pos[0];
      kept_q <= read_i && !flush_i && bin_kept(
          beta_q, guard_low_i, guard_high_i, tiled_i, points_i, half_step_i, upper_start_i
      );
      add_q <= kept_q && !flush_i;
      add_half_q <= half_q;
      if (load_i) begin
        branch_q      <= low[LimitW-1] ? '0 : low[BranchW-1:0];
        branch_last_q <= (high > valid_last) ? valid_last[BranchW-1:0] : high[BranchW-1:0];
        beta_q        <= beta_start;
        beta_first_q  <= beta_start;
        step_q        <= '0;
        span_q        <= span;
        sum_q         <= '0;
        count_q       <= '0;
      end else begin
        if (read_i) begin
          if (row_end) begin
            step_q   <= '0;
            beta_q   <= beta_first_q;
            branch_q <= branch_q + 1'b1;
          end else begin
            step_q <= step_q + 1'b1;
            beta_q <= (beta_q + 1'b1) & point_mask_i;
          end
        end
        if (add_q) begin
          sum_q   <= sum_q + SumW'(value);
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  assign addr_o  = {branch_q, pos[FftPosW-1:1]};
  assign last_o  = row_end && branch_q == branch_last_q;
  assign busy_o  = issued_q || kept_q || add_q;
  assign sum_o   = sum_q;
  assign count_o = count_q;

  `MRJ_ASSERT(NoLoadWhileReading, load_i |-> !read_i)
  `MRJ_ASSERT(BranchValid, read_i |-> BranchCountW'(branch_q) < valid_branches_i)
  `MRJ_ASSERT(SpanNotEmpty, read_i |-> span_q != '0)

endmodule
