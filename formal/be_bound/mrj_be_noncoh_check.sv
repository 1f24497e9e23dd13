// Noncoh bounds: input refused only briefly inside a block, the block end and the
// result within their bounds

`include "mrj_be_check.svh"

module mrj_be_noncoh_check
  import mrj_pkg::*;
#(
    parameter int unsigned BlockExtra  = 24,
    parameter int unsigned ResultExtra = 96
) (
    input logic      clk_i,
    input logic      rst_ni,
    input job_desc_t job_i,
    input logic      job_start_i,
    input logic      abort_i,
    input logic      blk_valid_i,
    input logic      blk_ready_o,
    input blk_cmd_t  blk_i,
    input logic      in_valid_i,
    input logic      in_ready_o,
    input fft_out_t  in_i,
    input logic      res_valid_o,
    input logic      res_ready_i,
    input logic      idle_o
);

  localparam int unsigned CountW = $clog2(NumBranches * MaxFft + 256) + 1;
  localparam int unsigned CellsW = 10;

  logic             clear;
  logic [FftPosW:0] points;

  assign clear  = job_start_i || abort_i;
  assign points = (FftPosW + 1)'(fft_points(job_i.fft_size));

  // Window read size: branches within W of the peak and bins within F of it
  logic [CellsW-1:0] window_branches;
  logic [CellsW-1:0] window_bins;
  logic [CountW-1:0] block_limit;
  logic [CountW-1:0] result_limit;

  always_comb begin
    window_branches = ({1'b0, job_i.excl_phase, 1'b1} >= 10'(NumBranches)) ? CellsW'(NumBranches) :
        CellsW'({job_i.excl_phase, 1'b1});
    window_bins = ({1'b0, job_i.excl_bin, 1'b1} >= 8'(points)) ? CellsW'(points) :
        CellsW'({job_i.excl_bin, 1'b1});
    block_limit = CountW'(window_branches) * CountW'(window_bins) + CountW'(BlockExtra);
    result_limit = block_limit + CountW'(ResultExtra);
  end

  // Input side, as the FFT sends it
  logic                   job_on_q;
  logic     [FftPosW-1:0] in_point_q;
  logic     [BranchW-1:0] in_branch_q;
  logic                   in_fire;
  logic                   in_held_q;
  fft_out_t               in_last_q;

  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_on_q    <= 1'b0;
      in_point_q  <= '0;
      in_branch_q <= '0;
      in_held_q   <= 1'b0;
      in_last_q   <= '0;
    end else begin
      in_held_q <= in_valid_i && !in_ready_o && !clear;
      in_last_q <= in_i;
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

  `MRJ_ASSUME(NcInOnlyInJob, rst_ni !== 1'b1 || !in_valid_i || job_on_q || clear)
  `MRJ_ASSUME(NcInPosition, rst_ni !== 1'b1 || !in_valid_i || in_i.pos == in_point_q)
  `MRJ_ASSUME(
      NcInLast,
      rst_ni !== 1'b1 || !in_valid_i || in_i.last == ((FftPosW + 1)'(in_point_q) == points - 1'b1))
  `MRJ_ASSUME(NcInBranch, rst_ni !== 1'b1 || !in_valid_i || in_i.branch == in_branch_q)
  `MRJ_ASSUME(
      NcInPassLast,
      rst_ni !== 1'b1 || !in_valid_i || in_i.pass_last == (in_branch_q == BranchW'(NumBranches - 1)))
  `MRJ_ASSUME(NcInHeld, rst_ni !== 1'b1 || clear || !in_held_q || (in_valid_i && in_i == in_last_q))

  // Block commands held here, mirrored from the handshakes: a command leaves with
  // the last input of its pass
  logic     [1:0] cmds_q;
  logic           cmd_push;
  logic           pass_end;
  blk_cmd_t       cmd_mem_q   [2];
  logic           cmd_read_q;
  logic           cmd_write_q;
  blk_cmd_t       cmd_head;

  assign cmd_push = blk_valid_i && blk_ready_o;
  assign pass_end = in_fire && in_i.last && in_i.pass_last;
  assign cmd_head = cmd_mem_q[cmd_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmds_q      <= '0;
      cmd_read_q  <= 1'b0;
      cmd_write_q <= 1'b0;
    end else if (abort_i) begin
      cmds_q      <= '0;
      cmd_read_q  <= 1'b0;
      cmd_write_q <= 1'b0;
    end else begin
      cmds_q <= cmds_q + 2'(cmd_push) - 2'(pass_end);
      if (cmd_push) begin
        cmd_write_q <= !cmd_write_q;
      end
      if (pass_end) begin
        cmd_read_q <= !cmd_read_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_push) begin
      cmd_mem_q[cmd_write_q] <= blk_i;
    end
  end

  // Block commands only in a job, held until taken; the command of a pass is
  // offered at the latest when its first output is
  logic     blk_held_q;
  blk_cmd_t blk_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_held_q <= 1'b0;
      blk_last_q <= '0;
    end else begin
      blk_held_q <= blk_valid_i && !blk_ready_o && !abort_i;
      blk_last_q <= blk_i;
    end
  end

  // Nothing follows the last pass of a job's last block
  logic job_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_done_q <= 1'b0;
    end else if (clear) begin
      job_done_q <= 1'b0;
    end else if (pass_end && cmd_head.last_pass && cmd_head.last_block) begin
      job_done_q <= 1'b1;
    end
  end

  `MRJ_ASSUME(NothingAfterLast,
              rst_ni !== 1'b1 || clear || !job_done_q || (!in_valid_i && !blk_valid_i))

  logic last_held;

  assign last_held = (cmds_q != '0 && cmd_head.last_pass && cmd_head.last_block) ||
                     (cmds_q == 2'd2 && cmd_mem_q[!cmd_read_q].last_pass &&
                      cmd_mem_q[!cmd_read_q].last_block);

  `MRJ_ASSUME(NoCommandAfterLast, rst_ni !== 1'b1 || abort_i || !last_held || !blk_valid_i)
  `MRJ_ASSUME(BlkOnlyInJob,
              rst_ni !== 1'b1 || !blk_valid_i || (job_on_q && !abort_i) || job_start_i)
  `MRJ_ASSUME(BlkHeld,
              rst_ni !== 1'b1 || abort_i || !blk_held_q || (blk_valid_i && blk_i == blk_last_q))
  `MRJ_ASSUME(BlkBeforeFrames, rst_ni !== 1'b1 || !in_valid_i || cmds_q != '0 || blk_valid_i)
  `MRJ_KIND(BlkMirror, rst_ni !== 1'b1 || cmds_q != 2'd3)

  // Refused input: one cycle at a time inside a block, and taken again within the
  // block limit after the last input of a block
  logic              in_refused;
  logic [CountW-1:0] refused_q;
  logic              block_end_q;
  logic [CountW-1:0] block_q;

  assign in_refused = in_valid_i && !in_ready_o && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q   <= '0;
      block_end_q <= 1'b0;
      block_q     <= '0;
    end else if (clear) begin
      refused_q   <= '0;
      block_end_q <= 1'b0;
      block_q     <= '0;
    end else begin
      if (!in_refused || block_end_q) begin
        refused_q <= '0;
      end else if (refused_q != '1) begin
        refused_q <= refused_q + CountW'(1);
      end
      if (pass_end && cmd_head.last_pass && !cmd_head.last_block) begin
        block_end_q <= 1'b1;
        block_q     <= '0;
      end else if (in_ready_o || idle_o) begin
        block_end_q <= 1'b0;
      end else if (block_end_q && block_q != '1) begin
        block_q <= block_q + CountW'(1);
      end
    end
  end

  `MRJ_KIND(RefusedBriefly, rst_ni !== 1'b1 || refused_q < CountW'(2))
  `MRJ_KIND(BlockEndInTime, rst_ni !== 1'b1 || !block_end_q || block_q < block_limit)

  // Result after the last input of the last block, held until taken
  logic              result_wait_q;
  logic [CountW-1:0] result_q;
  logic              res_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_wait_q <= 1'b0;
      result_q      <= '0;
      res_held_q    <= 1'b0;
    end else if (clear) begin
      result_wait_q <= 1'b0;
      result_q      <= '0;
      res_held_q    <= 1'b0;
    end else begin
      res_held_q <= res_valid_o && !res_ready_i;
      if (pass_end && cmd_head.last_pass && cmd_head.last_block) begin
        result_wait_q <= 1'b1;
        result_q      <= '0;
      end else if (res_valid_o) begin
        result_wait_q <= 1'b0;
      end else if (result_wait_q && result_q != '1) begin
        result_q <= result_q + CountW'(1);
      end
    end
  end

  `MRJ_KIND(ResultInTime, rst_ni !== 1'b1 || !result_wait_q || result_q < result_limit)
  `MRJ_KIND(ResultHeld, rst_ni !== 1'b1 || !res_held_q || res_valid_o)
  `MRJ_KIND(ResultAfterLast, rst_ni !== 1'b1 || !res_valid_o || result_wait_q || res_held_q)

endmodule
