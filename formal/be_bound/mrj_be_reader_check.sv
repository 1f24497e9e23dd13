// Reader bounds: slot release, bank reads and frame order

`include "mrj_be_check.svh"

module mrj_be_reader_check
  import mrj_pkg::*;
#(
    parameter int unsigned FirstExtra = 6
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic      [SegCountW-1:0] seg_count_i,
    input fft_size_e                 fft_size_i,
    input logic                      start_i,
    input logic                      fetch_busy_o,
    input logic                      rd_en_o,
    input logic                      fft_valid_o,
    input logic                      fft_ready_i,
    input fft_in_t                   fft_o,
    input logic                      release_o,
    input logic                      idle_o
);

  localparam int unsigned WaitW = $clog2(NumBranches * MaxFft + FirstExtra + 8) + 1;
  localparam int unsigned ReadW = $clog2(2 * NumBranches * 4) + 1;

  logic [FftPosW:0] points;
  logic [SegCountW-1:0] words;
  logic [FftPosW-1:0] point_q;
  logic [BranchW-1:0] branch_q;
  logic [   WaitW-1:0] first_limit;
  logic [   WaitW-1:0] release_limit;
  logic [   ReadW-1:0] read_limit;

  assign points        = (FftPosW + 1)'(fft_points(fft_size_i));
  assign words         = (seg_count_i + SegCountW'(15)) >> 4;
  assign first_limit   = WaitW'(FirstExtra) + 2 * WaitW'(words);
  assign release_limit = WaitW'(NumBranches) * WaitW'(points) + first_limit;
  assign read_limit    = ReadW'(2 * NumBranches) * ReadW'(words);

  // Job fields legal while the reader works, and changed only while it is idle
  logic      [SegCountW-1:0] seg_count_q;
  fft_size_e                 fft_size_q;
  logic                      checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q   <= 1'b0;
      seg_count_q <= '0;
      fft_size_q  <= FFT_16;
    end else begin
      checked_q   <= 1'b1;
      seg_count_q <= seg_count_i;
      fft_size_q  <= fft_size_i;
    end
  end

  `MRJ_ASSUME(
      ReaderFields,
      rst_ni !== 1'b1 || (idle_o && !start_i) || (seg_count_i != '0 && 32'(seg_count_i) <= MaxSegs && fft_size_i != fft_size_e'(2'd3) && (FftPosW + 1)'(seg_count_i) <= points))
`ifdef FORMAL
  // The proofs take one job's fields for the whole trace
  `MRJ_ASSUME(ReaderFieldsStable,
              !checked_q || (seg_count_i == seg_count_q && fft_size_i == fft_size_q))
`else
  `MRJ_ASSUME(
      ReaderFieldsStable,
      rst_ni !== 1'b1 || !checked_q || idle_o || (seg_count_i == seg_count_q && fft_size_i == fft_size_q))
`endif

  // Starts not yet released. Own cycles count from the later of the start and the
  // previous release, leaving out cycles in which the FFT refuses a point. The
  // first point must come within the first-point limit, and once a pass has
  // begun every own cycle passes a point.
  logic [1:0] pending_q;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] first_q;
  logic started;
  logic refused;
  logic restart;
  logic taken;
  logic mid_pass;
  logic in_pass_q;

  assign started = start_i && !clear_i;
  assign refused = fft_valid_o && !fft_ready_i;
  assign restart = release_o || (started && pending_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      wait_q    <= '0;
      first_q   <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
      wait_q    <= '0;
      first_q   <= '0;
    end else begin
      pending_q <= pending_q + 2'(started) - 2'(release_o);
      if (restart) begin
        wait_q  <= '0;
        first_q <= '0;
      end else if (pending_q != '0 && !refused) begin
        if (wait_q != '1) begin
          wait_q <= wait_q + WaitW'(1);
        end
        if (!mid_pass && !fft_valid_o && first_q != '1) begin
          first_q <= first_q + WaitW'(1);
        end
      end
    end
  end

  // Starts come only between fetches, and corr starts a slot only while at most one
  // read slot is not yet released
  `MRJ_ASSUME(ReaderStartFree, rst_ni !== 1'b1 || !start_i || !fetch_busy_o)
  `MRJ_ASSUME(ReaderStartSlot,
              rst_ni !== 1'b1 || !start_i || clear_i || pending_q != 2'd2 || release_o)

  `MRJ_KIND(FirstPointInTime, rst_ni !== 1'b1 || pending_q == '0 || first_q < first_limit)
  `MRJ_KIND(NoGapInPass, rst_ni !== 1'b1 || !mid_pass || fft_valid_o)
  `MRJ_KIND(ReleaseOnlyPending, rst_ni !== 1'b1 || !release_o || pending_q != '0)
  `MRJ_KIND(AtMostTwoPending, rst_ni !== 1'b1 || pending_q != 2'd3)
  `MRJ_KIND(QuietWithoutStart, rst_ni !== 1'b1 || pending_q != '0 || !fft_valid_o)
  `MRJ_KIND(BusyWhilePending, rst_ni !== 1'b1 || pending_q == '0 || !idle_o)
  `MRJ_KIND(FetchEndsFirst, rst_ni !== 1'b1 || !release_o || pending_q != 2'd1 || !fetch_busy_o)

`ifdef MRJ_BE_TOTAL
  // Own cycles before the first point are the first-point count, and after it
  // one a point
  logic [WaitW-1:0] progress;

  assign progress = WaitW'(branch_q) * WaitW'(points) + WaitW'(point_q);

  `MRJ_PROVE(HelperPointInFrame,
             rst_ni !== 1'b1 || pending_q == '0 || (FftPosW + 1)'(point_q) < points)
  `MRJ_PROVE(HelperInPassFlag, rst_ni !== 1'b1 || in_pass_q == (point_q != '0 || branch_q != '0))
  `MRJ_PROVE(HelperBeforeFirst, rst_ni !== 1'b1 || pending_q == '0 || mid_pass || wait_q == first_q)
  `MRJ_PROVE(HelperInPass,
             rst_ni !== 1'b1 || pending_q == '0 || !mid_pass || wait_q == first_q + progress)
`endif
  `MRJ_TOTAL(ReleaseInTime, rst_ni !== 1'b1 || pending_q == '0 || wait_q < release_limit)

  // Bank reads: never two cycles in a row, and a bounded number a start
  logic             rd_en_q;
  logic [ReadW-1:0] reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
      reads_q <= '0;
    end else begin
      rd_en_q <= rd_en_o;
      if (start_i || clear_i) begin
        reads_q <= '0;
      end else if (rd_en_o && reads_q != '1) begin
        reads_q <= reads_q + ReadW'(1);
      end
    end
  end

  `MRJ_KIND(ReadSpacing, rst_ni !== 1'b1 || !(rd_en_o && rd_en_q))
  `MRJ_KIND(ReadCount, rst_ni !== 1'b1 || idle_o || reads_q <= read_limit)

  // Frames leave whole and in order. A pass is under way from its first point
  // taken to its last.
  assign taken    = fft_valid_o && fft_ready_i;
  assign mid_pass = in_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pass_q <= 1'b0;
    end else if (clear_i) begin
      in_pass_q <= 1'b0;
    end else if (taken) begin
      in_pass_q <= !(fft_o.last && fft_o.pass_last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q  <= '0;
      branch_q <= '0;
    end else if (clear_i) begin
      point_q  <= '0;
      branch_q <= '0;
    end else if (taken) begin
      if ((FftPosW + 1)'(point_q) == points - 1'b1) begin
        point_q  <= '0;
        branch_q <= branch_q + BranchW'(1);
      end else begin
        point_q <= point_q + FftPosW'(1);
      end
    end
  end

  `MRJ_KIND(FrameFirst, rst_ni !== 1'b1 || !fft_valid_o || fft_o.first == (point_q == '0))
  `MRJ_KIND(
      FrameLast,
      rst_ni !== 1'b1 || !fft_valid_o || fft_o.last == ((FftPosW + 1)'(point_q) == points - 1'b1))
  `MRJ_KIND(FrameBranch, rst_ni !== 1'b1 || !fft_valid_o || fft_o.branch == branch_q)
  `MRJ_KIND(
      FramePassLast,
      rst_ni !== 1'b1 || !fft_valid_o || fft_o.pass_last == (branch_q == BranchW'(NumBranches - 1)))
  `MRJ_KIND(ReleaseAtPassEnd,
            rst_ni !== 1'b1 || release_o == (taken && fft_o.last && fft_o.pass_last && !clear_i))

endmodule
