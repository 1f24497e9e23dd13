// Job sequencer of the control unit
//
// The sequencer starts the head of the queue, checks the capture and the
// window, then walks the loops group, point, half and repeat. Every pass sends
// one pass command to the front end and queues one slot command for corr and
// one block command for noncoh, so the back end sees the passes in the same
// order. The job ends with the noncoh result, or after an abort once every
// unit is idle, and writes exactly one entry into the result FIFO.

`include "mrj_assert.svh"

module mrj_ctrl_seq
  import mrj_pkg::*;
#(
    parameter int unsigned WindowLenW = 19,
    parameter int unsigned WindowEndW = 28
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  job_desc_t                    job_i,
    input  logic        [WindowLenW-1:0] window_len_i,
    input  logic        [WindowEndW-1:0] window_end_i,
    input  logic        [           3:0] queue_count_i,
    input  logic                         load_ready_i,
    input  logic                         load_busy_i,
    input  logic                         load_done_i,
    input  code_src_e                    head_src_i,
    output logic                         load_o,
    input  logic                         hold_start_i,
    input  logic                         abort_cmd_i,
    input  cap_status_t                  cap_status_i,
    input  logic                         result_full_i,
    output logic                         result_write_o,
    output result_t                      result_o,
    output logic                         job_start_o,
    output logic                         abort_o,
    output logic                         job_running_o,
    output logic                         mem_running_o,
    output logic                         weil_running_o,
    output logic                         pass_valid_o,
    input  logic                         pass_ready_i,
    output pass_cmd_t                    pass_o,
    output logic                         rd_cmd_valid_o,
    input  logic                         rd_cmd_ready_i,
    output slot_cmd_t                    rd_cmd_o,
    output logic                         blk_valid_o,
    input  logic                         blk_ready_i,
    output blk_cmd_t                     blk_o,
    input  logic                         res_valid_i,
    output logic                         res_ready_o,
    input  nc_result_t                   res_i,
    input  logic                         units_idle_i
);

  localparam int unsigned LeftW = PhaseW + 1;
  localparam int unsigned AbortWaitW = 2;
  localparam int unsigned CmdDepth = 2;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_LOAD,
    JOB_CHECK,
    JOB_START,
    JOB_RUN,
    JOB_ABORT
  } job_state_e;

  job_state_e state_d, state_q;

  // The sequencer reads only some descriptor fields and the flags of the
  // capture status.
  logic unused_inputs;

  assign unused_inputs = ^{job_i, window_len_i, cap_status_i};

  // Job geometry
  logic [PointW:0] fft_n;
  logic tiled;
  logic signed [PointW:0] point_low;
  logic signed [PointW:0] point_high;
  logic [PointW:0] point_count;
  logic [LeftW-1:0] two_c;
  logic [31:0] carr_first;
  logic [31:0] code_first;

  assign fft_n = (PointW + 1)'(16) << job_i.fft_size;
  assign tiled = ({1'b0, job_i.freq_step_bins} == fft_n);
  assign point_low = tiled ? -(PointW + 1)'(1) : '0;
  assign point_count = {1'b0, job_i.freq_count};
  assign point_high = tiled ? $signed(point_count) : $signed(point_count - 1'b1);
  assign two_c = {1'b0, job_i.code_len, 1'b0};
  assign carr_first = tiled ? job_i.carr_start - job_i.carr_step : job_i.carr_start;
  assign code_first = tiled ? job_i.code_start - job_i.code_step : job_i.code_start;

  // Loop state
  logic issuing_d, issuing_q;
  logic seek_d, seek_q;
  logic [PhaseW-1:0] phase_d, phase_q;
  logic [LeftW-1:0] left_d, left_q;
  logic signed [PointW:0] point_d, point_q;
  logic [31:0] carr_d, carr_q;
  logic [31:0] code_d, code_q;
  logic half_d, half_q;
  logic [RepeatW-1:0] repeat_d, repeat_q;
  logic [15:0] window_d, window_q;

  logic last_repeat;
  logic last_half;
  logic last_point;
  logic last_group;
  logic [LeftW-1:0] phase_sum;
  logic [PhaseW-1:0] phase_next;
  logic [BranchCountW-1:0] valid_branches;

  assign last_repeat = (repeat_q == job_i.repeats - 1'b1);
  assign last_half = !job_i.scpc || half_q;
  assign last_point = (point_q == point_high);
  assign last_group = (left_q <= LeftW'(NumBranches));
  assign phase_sum = {1'b0, phase_q} + LeftW'(NumBranches);
  assign phase_next = (phase_sum >= two_c) ? PhaseW'(phase_sum - two_c) : PhaseW'(phase_sum);
  assign valid_branches = last_group ? BranchCountW'(left_q) : BranchCountW'(NumBranches);

  // Commands of the current pass
  logic rd_room;
  logic blk_room;
  logic fire;
  slot_cmd_t rd_next;
  blk_cmd_t blk_next;

  assign pass_valid_o = (state_q == JOB_RUN) && issuing_q && rd_room && blk_room;
  assign fire = pass_valid_o && pass_ready_i;

  assign pass_o = '{
          seek: seek_q,
          first_window: (repeat_q == '0),
          group_phase: phase_q,
          carr_word: carr_q,
          code_word: code_q,
          subcarrier: job_i.scpc ? (half_q ? SUB_COSINE : SUB_SINE) : job_i.subcarrier,
          window_start: window_q
      };

  assign rd_next = '{last_of_job: last_repeat && last_half && last_point && last_group};

  assign blk_next = '{
          first_pass: !half_q && (repeat_q == '0),
          last_pass: last_half && last_repeat,
          last_block: last_point && last_group,
          guard_low: tiled && (point_q == point_low),
          guard_high: tiled && (point_q == point_high),
          point: point_q[PointW-1:0],
          group_phase: phase_q,
          valid_branches: valid_branches
      };

  // Job control
  logic start;
  logic result_now;
  logic abort_job;
  logic abort_d, abort_q;
  logic [AbortWaitW-1:0] abort_wait_d, abort_wait_q;
  logic [CycleW-1:0] cycles_d, cycles_q;
  code_src_e run_src_d, run_src_q;
  status_e status;
  nc_result_t nc;

  assign start = (state_q == JOB_IDLE) && (queue_count_i != '0) && load_ready_i && !hold_start_i &&
                 !cap_status_i.busy && !result_full_i;
  assign res_ready_o = (state_q == JOB_RUN);
  assign result_now = result_write_o;

  // An abort that meets the result write leaves the job its own status
  assign abort_job = abort_cmd_i && (state_q != JOB_IDLE) && (state_q != JOB_ABORT) && !result_now;

  always_comb begin
    state_d        = state_q;
    issuing_d      = issuing_q;
    seek_d         = seek_q;
    phase_d        = phase_q;
    left_d         = left_q;
    point_d        = point_q;
    carr_d         = carr_q;
    code_d         = code_q;
    half_d         = half_q;
    repeat_d       = repeat_q;
    window_d       = window_q;
    abort_wait_d   = abort_wait_q;
    run_src_d      = run_src_q;
    result_write_o = 1'b0;
    status         = STATUS_DONE;
    nc             = '0;
    load_o         = 1'b0;

    unique case (state_q)
      JOB_IDLE: begin
        if (start) begin
          load_o    = 1'b1;
          run_src_d = head_src_i;
          state_d   = JOB_LOAD;
        end
      end

      JOB_LOAD: begin
        if (load_done_i) begin
          state_d = JOB_CHECK;
        end
      end

      JOB_CHECK: begin
        if (!cap_status_i.valid) begin
          result_write_o = 1'b1;
          status         = STATUS_NO_CAPTURE;
          state_d        = JOB_IDLE;
        end else if (window_end_i > WindowEndW'(cap_status_i.length)) begin
          result_write_o = 1'b1;
          status         = STATUS_BAD_WINDOW;
          state_d        = JOB_IDLE;
        end else begin
          seek_d   = 1'b1;
          phase_d  = job_i.phase_start;
          left_d   = LeftW'(job_i.phase_count);
          point_d  = point_low;
          carr_d   = carr_first;
          code_d   = code_first;
          half_d   = 1'b0;
          repeat_d = '0;
          window_d = job_i.window_offset;
          state_d  = JOB_START;
        end
      end

      JOB_START: begin
        issuing_d = 1'b1;
        state_d   = JOB_RUN;
      end

      JOB_RUN: begin
        if (fire) begin
          seek_d = 1'b0;
          if (!last_repeat) begin
            repeat_d = repeat_q + 1'b1;
            window_d = window_q + 16'(window_len_i);
          end else begin
            repeat_d = '0;
            window_d = job_i.window_offset;
            half_d   = !last_half;
            if (last_half) begin
              if (!last_point) begin
                point_d = point_q + (PointW + 1)'(1);
                carr_d  = carr_q + job_i.carr_step;
                code_d  = code_q + job_i.code_step;
              end else begin
                point_d = point_low;
                carr_d  = carr_first;
                code_d  = code_first;
                if (!last_group) begin
                  seek_d  = 1'b1;
                  phase_d = phase_next;
                  left_d  = left_q - LeftW'(NumBranches);
                end else begin
                  issuing_d = 1'b0;
                end
              end
            end
          end
        end
        if (res_valid_i) begin
          result_write_o = 1'b1;
          status         = STATUS_DONE;
          nc             = res_i;
          state_d        = JOB_IDLE;
        end
      end

      // Skip the first cycles after abort_o, in which an idle flag can still
      // show the state before the abort.
      JOB_ABORT: begin
        if (abort_wait_q != '1) begin
          abort_wait_d = abort_wait_q + 1'b1;
        end else if (units_idle_i && !load_busy_i) begin
          result_write_o = 1'b1;
          status         = STATUS_ABORTED;
          state_d        = JOB_IDLE;
        end
      end

      default: state_d = JOB_IDLE;
    endcase

    if (abort_job) begin
      issuing_d    = 1'b0;
      abort_wait_d = '0;
      state_d      = JOB_ABORT;
    end
  end

  always_comb begin
    cycles_d = cycles_q + 1'b1;
    if (start) begin
      cycles_d = CycleW'(1);
    end
  end

  assign abort_d = abort_job || (abort_cmd_i && cap_status_i.busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= JOB_IDLE;
      issuing_q    <= 1'b0;
      abort_q      <= 1'b0;
      abort_wait_q <= '0;
      cycles_q     <= '0;
      run_src_q    <= CODE_LFSR;
      seek_q       <= 1'b0;
      phase_q      <= '0;
      left_q       <= '0;
      point_q      <= '0;
      carr_q       <= '0;
      code_q       <= '0;
      half_q       <= 1'b0;
      repeat_q     <= '0;
      window_q     <= '0;
    end else begin
      state_q      <= state_d;
      issuing_q    <= issuing_d;
      abort_q      <= abort_d;
      abort_wait_q <= abort_wait_d;
      cycles_q     <= cycles_d;
      run_src_q    <= run_src_d;
      seek_q       <= seek_d;
      phase_q      <= phase_d;
      left_q       <= left_d;
      point_q      <= point_d;
      carr_q       <= carr_d;
      code_q       <= code_d;
      half_q       <= half_d;
      repeat_q     <= repeat_d;
      window_q     <= window_d;
    end
  end

  assign result_o       = '{tag: job_i.tag, status: status, nc: nc, cycles: cycles_q};

  assign job_start_o    = (state_q == JOB_START);
  assign abort_o        = abort_q;
  assign job_running_o  = (state_q != JOB_IDLE);
  assign mem_running_o  = job_running_o && (run_src_q == CODE_MEMORY);
  assign weil_running_o = job_running_o && (run_src_q == CODE_WEIL);

  // Back-end command buffers
  logic flush_cmds;
  logic [$clog2(CmdDepth + 1)-1:0] rd_count;
  logic [$clog2(CmdDepth + 1)-1:0] blk_count;

  assign flush_cmds = abort_job;

  mrj_ctrl_fifo #(
      .Width($bits(slot_cmd_t)),
      .Depth(CmdDepth)
  ) u_rd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_cmds),
      .in_valid_i (fire),
      .in_ready_o (rd_room),
      .in_i       (rd_next),
      .out_valid_o(rd_cmd_valid_o),
      .out_ready_i(rd_cmd_ready_i),
      .out_o      (rd_cmd_o),
      .count_o    (rd_count)
  );

  mrj_ctrl_fifo #(
      .Width($bits(blk_cmd_t)),
      .Depth(CmdDepth)
  ) u_blk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_cmds),
      .in_valid_i (fire),
      .in_ready_o (blk_room),
      .in_i       (blk_next),
      .out_valid_o(blk_valid_o),
      .out_ready_i(blk_ready_i),
      .out_o      (blk_o),
      .count_o    (blk_count)
  );

  // Only an abort withdraws a pass command
  `MRJ_ASSERT(PassHeld, pass_valid_o && !pass_ready_i && !abort_job |=> pass_valid_o)
  `MRJ_ASSERT(PassStable, pass_valid_o && !pass_ready_i && !abort_job |=> $stable(pass_o))
  `MRJ_ASSERT(NoResultWhenFull, result_write_o |-> !result_full_i)
  `MRJ_ASSERT(ResultAfterLastPass, res_valid_i && res_ready_o |-> !issuing_q)
  `MRJ_ASSERT(CommandsDrainedAtResult,
              res_valid_i && res_ready_o |-> rd_count == '0 && blk_count == '0)
  `MRJ_ASSERT(AbortBound, abort_job |-> ##[1:255] result_write_o)
  `MRJ_ASSERT_KNOWN(PassValidKnown, pass_valid_o)
  `MRJ_ASSERT_KNOWN(RdValidKnown, rd_cmd_valid_o)
  `MRJ_ASSERT_KNOWN(BlkValidKnown, blk_valid_o)
  `MRJ_ASSERT_KNOWN(JobStartKnown, job_start_o)
  `MRJ_ASSERT_KNOWN(AbortKnown, abort_o)
  `MRJ_COVER(AbortWhileLoading, abort_job && state_q == JOB_LOAD)
  `MRJ_COVER(AbortWhileRunning, abort_job && state_q == JOB_RUN)

endmodule
