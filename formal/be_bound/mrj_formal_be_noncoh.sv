// Noncoh harness: FFT frames in order, block commands of any kind, free result ready

`include "mrj_formal.svh"

module mrj_formal_be_noncoh
  import mrj_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      job_start_i,
    input logic      abort_i,
    input job_desc_t job_next_i,
    input logic      blk_valid_i,
    input blk_cmd_t  blk_i,
    input logic      in_valid_i,
    input fft_out_t  in_i,
    input logic      res_ready_i
);

  `MRJ_RESET_FIRST

  // One descriptor for the whole trace, legal for the fields noncoh reads
  job_desc_t job_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_next_i;
  end

  `MRJ_ASSUME(OneJob, formal_first_q || job_next_i == job_q)
  `MRJ_ASSUME(JobSize, job_next_i.fft_size != fft_size_e'(2'd3))

  logic [FftPosW:0] points;

  assign points = (FftPosW + 1)'(fft_points(job_next_i.fft_size));

  `MRJ_ASSUME(
      JobStep,
      job_next_i.freq_step_bins != '0 && !job_next_i.freq_step_bins[0] && (FftPosW + 1)'(job_next_i.freq_step_bins) <= points)

  // One branch group a trace
  logic [BranchCountW-1:0] valid_branches_q;
  logic [      PhaseW-1:0] group_phase_q;

  always_ff @(posedge clk_i) begin
    valid_branches_q <= blk_i.valid_branches;
    group_phase_q    <= blk_i.group_phase;
  end

  `MRJ_ASSUME(
      BlkBranches,
      blk_i.valid_branches != '0 && 32'(blk_i.valid_branches) <= NumBranches && (formal_first_q || (blk_i.valid_branches == valid_branches_q && blk_i.group_phase == group_phase_q)))

  logic       blk_ready;
  logic       in_ready;
  logic       res_valid;
  nc_result_t res;
  logic       idle;

  mrj_noncoh u_noncoh (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_next_i),
      .job_start_i(job_start_i),
      .abort_i    (abort_i),
      .blk_valid_i(blk_valid_i),
      .blk_ready_o(blk_ready),
      .blk_i      (blk_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready_i),
      .res_o      (res),
      .coh_sat_i  (1'b0),
      .fft_sat_i  (1'b0),
      .idle_o     (idle)
  );

  // A job starts only on an idle unit, after the previous result or abort
  `MRJ_ASSUME(StartWhenIdle, !job_start_i || idle)

  mrj_be_noncoh_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_next_i),
      .job_start_i(job_start_i),
      .abort_i    (abort_i),
      .blk_valid_i(blk_valid_i),
      .blk_ready_o(blk_ready),
      .blk_i      (blk_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready_i),
      .idle_o     (idle)
  );

`ifdef MRJ_BE_HELP
  // Helper invariants for the induction: the check's command copy, pair phase and
  // flags follow the unit, and the time spent since the last input of a block is
  // bounded by the work done in each state
  localparam int unsigned SpendW = 12;
  localparam int unsigned DrainMax = 12;
  localparam int unsigned DecideCycles = 78;

  typedef enum logic [2:0] {
    NcRun,
    NcDrain,
    NcScan,
    NcScanWait,
    NcBlockEnd,
    NcDecide,
    NcResult
  } nc_state_e;

  nc_state_e               state;
  logic      [ SpendW-1:0] spent;
  logic      [ SpendW-1:0] cells_max;
  logic      [ SpendW-1:0] cells_done;
  logic      [ SpendW-1:0] decide_left;
  logic      [BranchW-1:0] scan_first_q;
  logic                    busy_end;

  assign state = nc_state_e'(u_noncoh.state_q);
  assign busy_end = u_check.block_end_q || u_check.result_wait_q;
  assign spent = u_check.block_end_q ? SpendW'(u_check.block_q) : SpendW'(u_check.result_q);
  assign cells_max = SpendW'(u_check.window_branches) * SpendW'(u_check.window_bins);
  assign cells_done = SpendW'(u_noncoh.u_window.branch_q - scan_first_q) *
                      SpendW'(u_noncoh.u_window.span_q) + SpendW'(u_noncoh.u_window.step_q);

  // First branch of the window, as the window loads it in every drain cycle
  localparam int unsigned LowW = ((BranchW > 8) ? BranchW : 8) + 2;

  always_ff @(posedge clk_i) begin
    if (state == NcDrain) begin
      scan_first_q <= u_noncoh.u_window.low[LowW-1] ? '0 : u_noncoh.u_window.low[BranchW-1:0];
    end
  end

  always_comb begin
    unique case (u_noncoh.u_decide.phase_q)
      2'd1: decide_left = SpendW'(DecideCycles);
      2'd2:
      decide_left = u_noncoh.u_decide.div_busy ?
          SpendW'(u_noncoh.u_decide.u_div.count_q) + SpendW'(20) : SpendW'(20);
      2'd3: decide_left = SpendW'(19) - SpendW'(u_noncoh.u_decide.step_q);
      default: decide_left = SpendW'(u_noncoh.u_decide.done_q ? 1 : 0);
    endcase
  end

  `MRJ_PROVE(HelperCmdCount, !rst_ni || u_check.cmds_q == u_noncoh.cmd_count_q)
  `MRJ_PROVE(
      HelperCmdPointers,
      !rst_ni || (u_check.cmd_read_q == u_noncoh.cmd_read_q && u_check.cmd_write_q == u_noncoh.cmd_write_q))
  `MRJ_PROVE(HelperCmdOrder,
             !rst_ni || u_check.cmd_write_q == (u_check.cmd_read_q ^ u_check.cmds_q[0]))
  `MRJ_PROVE(HelperCmdHead,
             !rst_ni || u_check.cmds_q == '0 || u_check.cmd_head == u_noncoh.cmd_head)
  `MRJ_PROVE(
      HelperCmdNext,
      !rst_ni || u_check.cmds_q != 2'd2 || u_check.cmd_mem_q[!u_check.cmd_read_q] == u_noncoh.cmd_q[!u_noncoh.cmd_read_q])
  `MRJ_PROVE(HelperPair, !rst_ni || u_noncoh.odd_next_q == u_check.in_point_q[0])
  `MRJ_PROVE(
      HelperOddHistory,
      !rst_ni || !(u_noncoh.odd_history_q[2] && u_noncoh.odd_history_q[1]) && !(u_noncoh.odd_history_q[1] && u_noncoh.odd_history_q[0]))
  `MRJ_PROVE(HelperFlags, !rst_ni || !(u_check.block_end_q && u_check.result_wait_q))
  `MRJ_PROVE(HelperBusyFlag, !rst_ni || (state == NcRun || state == NcResult) || busy_end)
  `MRJ_PROVE(HelperResultFlag, !rst_ni || !u_check.result_wait_q || state != NcRun)
  `MRJ_PROVE(HelperBlockFlag,
             !rst_ni || !u_check.block_end_q || (state != NcDecide && state != NcResult))
  `MRJ_PROVE(
      HelperLastBlock,
      !rst_ni || !busy_end || state == NcRun || u_noncoh.blk_last_block_q == u_check.result_wait_q)
  `MRJ_PROVE(
      HelperLastAtTail,
      !rst_ni || u_check.cmds_q != 2'd2 || !(u_check.cmd_head.last_pass && u_check.cmd_head.last_block))
  `MRJ_PROVE(HelperResultDone, !rst_ni || state != NcResult || u_check.job_done_q)
  `MRJ_PROVE(
      HelperDoneAtStart,
      !rst_ni || !u_check.job_done_q || (u_check.in_point_q == '0 && u_check.in_branch_q == '0 && !u_check.block_end_q))
  `MRJ_PROVE(HelperWaitDone, !rst_ni || !u_check.result_wait_q || u_check.job_done_q)
  `MRJ_PROVE(HelperDone, !rst_ni || !u_check.job_done_q || u_check.cmds_q == '0)
  `MRJ_PROVE(HelperDrain, !rst_ni || !busy_end || state != NcDrain || spent <= SpendW'(DrainMax))
  `MRJ_PROVE(
      HelperGroup,
      !rst_ni || u_noncoh.blk_valid_branches_q == '0 || u_noncoh.blk_valid_branches_q == valid_branches_q)
  `MRJ_PROVE(
      HelperCmdGroup,
      !rst_ni || u_check.cmds_q == '0 || u_noncoh.cmd_head.valid_branches == valid_branches_q)
  `MRJ_PROVE(
      HelperCmdGroupNext,
      !rst_ni || u_check.cmds_q != 2'd2 || u_noncoh.cmd_q[!u_noncoh.cmd_read_q].valid_branches == valid_branches_q)
  for (genvar entry = 0; entry < NumPeaks; entry++) begin : g_entry
    `MRJ_PROVE(HelperEntryBranch,
               !rst_ni || !u_noncoh.u_peaks.entry_q[entry].peak.valid ||
               BranchCountW'(u_noncoh.u_peaks.entry_q[entry].branch) < u_noncoh.blk_valid_branches_q)
  end
  `MRJ_PROVE(
      HelperStageBranch,
      !rst_ni || !u_noncoh.u_peaks.stage_q.peak.valid || BranchCountW'(u_noncoh.u_peaks.stage_q.branch) < u_noncoh.blk_valid_branches_q)
  `MRJ_PROVE(
      HelperCellBranch,
      !rst_ni || !u_noncoh.cell_q.valid || BranchCountW'(u_noncoh.cell_branch_q) < u_noncoh.blk_valid_branches_q)
  `MRJ_PROVE(
      HelperScanRange,
      !rst_ni || state != NcScan || (u_noncoh.u_window.branch_q >= scan_first_q && u_noncoh.u_window.branch_q <= u_noncoh.u_window.branch_last_q && SpendW'(u_noncoh.u_window.branch_last_q - scan_first_q) < SpendW'(u_check.window_branches) && SpendW'(u_noncoh.u_window.span_q) == SpendW'(u_check.window_bins) && u_noncoh.u_window.step_q < u_noncoh.u_window.span_q))
  `MRJ_PROVE(HelperScan,
             !rst_ni || !busy_end || state != NcScan || spent <= SpendW'(DrainMax + 1) + cells_done)
  `MRJ_PROVE(
      HelperScanWait,
      !rst_ni || !busy_end || state != NcScanWait || spent <= SpendW'(DrainMax + 4) + cells_max)
  `MRJ_PROVE(
      HelperBlockEnd,
      !rst_ni || !busy_end || state != NcBlockEnd || spent <= SpendW'(DrainMax + 5) + cells_max)
  `MRJ_PROVE(HelperPairCommand, !rst_ni || !u_noncoh.odd_next_q || u_check.cmds_q != '0)
  `MRJ_PROVE(HelperPairOutsideRun, !rst_ni || state == NcRun || !u_noncoh.odd_next_q)
  `MRJ_PROVE(
      HelperRunAfterBlock,
      !rst_ni || !u_check.block_end_q || state != NcRun || (!u_noncoh.odd_next_q && u_noncoh.pipe_empty))
  `MRJ_PROVE(
      HelperBackToRun,
      !rst_ni || !u_check.block_end_q || state != NcRun || spent <= SpendW'(DrainMax + 6) + cells_max)
  `MRJ_PROVE(
      HelperDecidePhase,
      !rst_ni || (state == NcDecide ? (u_noncoh.u_decide.phase_q != 2'd0 || u_noncoh.u_decide.done_q) : (u_noncoh.u_decide.phase_q == 2'd0 && !u_noncoh.u_decide.div_busy)))
  `MRJ_PROVE(HelperDecideStep,
             !rst_ni || u_noncoh.u_decide.phase_q != 2'd3 || u_noncoh.u_decide.step_q <= 5'd17)
  `MRJ_PROVE(
      HelperDivCount,
      !rst_ni || !u_noncoh.u_decide.div_busy || (u_noncoh.u_decide.u_div.count_q != '0 && u_noncoh.u_decide.u_div.count_q <= 6'd56))
  `MRJ_PROVE(HelperDivPhase,
             !rst_ni || !u_noncoh.u_decide.div_busy || u_noncoh.u_decide.phase_q == 2'd2)
  `MRJ_PROVE(
      HelperDecide,
      !rst_ni || !u_check.result_wait_q || state != NcDecide || spent + decide_left <= SpendW'(DrainMax + 6 + DecideCycles) + cells_max)
`endif

  logic unused_outputs;

  assign unused_outputs = ^{res, idle};

endmodule
