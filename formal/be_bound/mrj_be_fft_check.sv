// FFT bounds: input held only behind a full output or a drain at a pass start,
// output frames in order, and the last frame of a pass out within a bound

`include "mrj_be_check.svh"

module mrj_be_fft_check
  import mrj_pkg::*;
#(
    parameter int unsigned DrainLimit   = 24,
    parameter int unsigned LatencyExtra = 24
) (
    input logic      clk_i,
    input logic      rst_ni,
    input job_desc_t job_i,
    input logic      job_start_i,
    input logic      abort_i,
    input logic      in_valid_i,
    input logic      in_ready_o,
    input fft_in_t   in_i,
    input logic      out_valid_o,
    input logic      out_ready_i,
    input fft_out_t  out_o
);

  localparam int unsigned CountW = 8;

  logic                  clear;
  logic      [FftPosW:0] points;
  fft_size_e             size_q;

  assign clear  = job_start_i || abort_i;
  assign points = (FftPosW + 1)'(fft_points(size_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= FFT_64;
    end else if (job_start_i) begin
      size_q <= job_i.fft_size;
    end
  end

  // Input side: frames whole and in order, no gap inside a pass, held until taken,
  // and only during a job
  logic                  job_on_q;
  logic    [FftPosW-1:0] in_point_q;
  logic    [BranchW-1:0] in_branch_q;
  logic                  in_fire;
  logic                  in_mid_pass;
  logic                  in_pass_q;
  logic                  in_held_q;
  fft_in_t               in_last_q;

  assign in_fire     = in_valid_i && in_ready_o;
  assign in_mid_pass = in_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_on_q    <= 1'b0;
      in_point_q  <= '0;
      in_branch_q <= '0;
      in_held_q   <= 1'b0;
      in_last_q   <= '0;
      in_pass_q   <= 1'b0;
    end else begin
      in_held_q <= in_valid_i && !in_ready_o && !clear;
      in_last_q <= in_i;
      if (clear) begin
        in_pass_q <= 1'b0;
      end else if (in_fire) begin
        in_pass_q <= !(in_i.last && in_i.pass_last);
      end
      if (job_start_i) begin
        job_on_q <= 1'b1;
      end else if (abort_i) begin
        job_on_q <= 1'b0;
      end
      if (clear) begin
        in_point_q  <= '0;
        in_branch_q <= '0;
      end else if (in_fire) begin
        if ((FftPosW + 1)'(in_point_q) == points - 1'b1) begin
          in_point_q  <= '0;
          in_branch_q <= in_branch_q + BranchW'(1);
        end else begin
          in_point_q <= in_point_q + FftPosW'(1);
        end
      end
    end
  end

  `MRJ_ASSUME(InOnlyInJob, rst_ni !== 1'b1 || !in_valid_i || job_on_q || clear)
  `MRJ_ASSUME(InFirst, rst_ni !== 1'b1 || !in_valid_i || in_i.first == (in_point_q == '0))
  `MRJ_ASSUME(
      InLast,
      rst_ni !== 1'b1 || !in_valid_i || in_i.last == ((FftPosW + 1)'(in_point_q) == points - 1'b1))
  `MRJ_ASSUME(InBranch, rst_ni !== 1'b1 || !in_valid_i || in_i.branch == in_branch_q)
  `MRJ_ASSUME(
      InPassLast,
      rst_ni !== 1'b1 || !in_valid_i || in_i.pass_last == (in_branch_q == BranchW'(NumBranches - 1)))
  `MRJ_ASSUME(InNoGap, rst_ni !== 1'b1 || clear || !in_mid_pass || in_valid_i)
  `MRJ_ASSUME(InHeld, rst_ni !== 1'b1 || clear || !in_held_q || (in_valid_i && in_i == in_last_q))

  // A refused input is explained by a refused output two cycles before, except
  // while a drain holds the first point of a pass, which ends within DrainLimit
  // cycles that the output does not refuse. The FFT's input buffer has then
  // taken the first two points, so the third point of the pass is the one held.
  logic              out_refused;
  logic [       1:0] out_refused_q;
  logic              in_refused;
  logic              own_stall;
  logic [CountW-1:0] drain_q;

  assign out_refused = out_valid_o && !out_ready_i;
  assign in_refused  = in_valid_i && !in_ready_o && !clear;
  assign own_stall   = in_refused && !out_refused_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_refused_q <= '0;
      drain_q       <= '0;
    end else begin
      out_refused_q <= {out_refused_q[0], out_refused};
      if (clear || in_fire) begin
        drain_q <= '0;
      end else if (in_valid_i && !out_refused && drain_q != '1) begin
        drain_q <= drain_q + CountW'(1);
      end
    end
  end

  `MRJ_KIND(StallAtPassStart,
            rst_ni !== 1'b1 || !own_stall || !in_mid_pass ||
                (in_branch_q == '0 && in_point_q == FftPosW'(2)))
  `MRJ_KIND(DrainInTime, rst_ni !== 1'b1 || drain_q < CountW'(DrainLimit) + CountW'(points))

  // Output side: frames in position order, with the branch and pass flag of their input
  logic [FftPosW-1:0] out_point_q;
  logic [BranchW-1:0] out_branch_q;
  logic               out_fire;

  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_point_q  <= '0;
      out_branch_q <= '0;
    end else if (clear) begin
      out_point_q  <= '0;
      out_branch_q <= '0;
    end else if (out_fire) begin
      if ((FftPosW + 1)'(out_point_q) == points - 1'b1) begin
        out_point_q  <= '0;
        out_branch_q <= out_branch_q + BranchW'(1);
      end else begin
        out_point_q <= out_point_q + FftPosW'(1);
      end
    end
  end

  `MRJ_KIND(OutPosition, rst_ni !== 1'b1 || !out_valid_o || out_o.pos == out_point_q)
  `MRJ_KIND(
      OutLast,
      rst_ni !== 1'b1 || !out_valid_o || out_o.last == ((FftPosW + 1)'(out_point_q) == points - 1'b1))
  `MRJ_KIND(OutBranch, rst_ni !== 1'b1 || !out_valid_o || out_o.branch == out_branch_q)
  `MRJ_KIND(
      OutPassLast,
      rst_ni !== 1'b1 || !out_valid_o || out_o.pass_last == (out_branch_q == BranchW'(NumBranches - 1)))
  `MRJ_KIND(OutOnlyInJob, rst_ni !== 1'b1 || !out_valid_o || job_on_q)

  // The last output of a pass leaves within the latency bound of its last input,
  // counting cycles in which the output is not refused
  logic              pass_in_q;
  logic [CountW-1:0] latency_q;
  logic              pass_in_end;
  logic              pass_out_end;

  assign pass_in_end  = in_fire && in_i.last && in_i.pass_last;
  assign pass_out_end = out_fire && out_o.last && out_o.pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_in_q <= 1'b0;
      latency_q <= '0;
    end else if (clear) begin
      pass_in_q <= 1'b0;
      latency_q <= '0;
    end else if (pass_in_end) begin
      pass_in_q <= 1'b1;
      latency_q <= '0;
    end else if (pass_out_end) begin
      pass_in_q <= 1'b0;
    end else if (pass_in_q && !out_refused && latency_q != '1) begin
      latency_q <= latency_q + CountW'(1);
    end
  end

  `MRJ_KIND(PassOutInTime,
            rst_ni !== 1'b1 || !pass_in_q || latency_q < CountW'(LatencyExtra) + CountW'(points))
  `MRJ_KIND(PassOutAfterIn, rst_ni !== 1'b1 || !pass_out_end || pass_in_q)

endmodule
