// FFT harness: frames as the reader sends them, free output ready, one FFT size a trace

`include "mrj_formal.svh"

module mrj_formal_be_fft
  import mrj_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      job_start_i,
    input logic      abort_i,
    input job_desc_t job_next_i,
    input logic      in_valid_i,
    input fft_in_t   in_i,
    input logic      out_ready_i
);

  `MRJ_RESET_FIRST

  job_desc_t job_q;
  job_desc_t job;

  assign job = job_start_i ? job_next_i : job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_start_i) begin
      job_q <= job_next_i;
    end
  end

  // One FFT size for the whole trace
  `MRJ_ASSUME(OneSize, !job_start_i || (job_next_i.fft_size == `MRJ_BE_FFT_SIZE))

  logic     in_ready;
  logic     out_valid;
  fft_out_t out_data;
  logic     idle;

  mrj_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job),
      .job_start_i(job_start_i),
      .abort_i    (abort_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_data),
      .sat_o      (),
      .idle_o     (idle)
  );

  mrj_be_fft_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job),
      .job_start_i(job_start_i),
      .abort_i    (abort_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_data)
  );

`ifdef MRJ_BE_HELP
  // Helper invariants for the induction, written for N = 16, where stages 2 to
  // 5 are in use. We list the valid bits of the pipeline as one shift register
  // (hist, 0 is the input register), which moves by one place a tick. Its tag
  // at place j is the frame count minus j + 1, and every aligned frame in it is
  // either whole or empty, because a drain only starts and ends at a frame
  // boundary. The tag registers are compared only once they have been written
  // since the count last started over (since_q).
  localparam int unsigned HistLen = 28;
  localparam int unsigned TagLen = 13;
  localparam int unsigned FlatW = BranchW + 4;

  if (`MRJ_BE_FFT_SIZE != FFT_16) begin : g_size_error
    $error("the helper invariants hold for 16-point frames only");
  end

  logic [HistLen-1:0] hist;
  logic [FftPosW-1:0] tags[TagLen];
  logic [3:0] tag_offsets[TagLen];
  logic [7:0] hist_count;
  logic [3:0] count;
  logic restart;
  logic [3:0] since_q;

  assign hist = {
    u_fft.g_stage[5].u_stage.result_valid_q, u_fft.g_stage[5].u_stage.part_valid_q,
    u_fft.g_stage[5].u_stage.op_valid_q, u_fft.g_stage[5].u_stage.line_valid_q[0],
    u_fft.g_stage[4].u_stage.result_valid_q, u_fft.g_stage[4].u_stage.part_valid_q,
    u_fft.g_stage[4].u_stage.op_valid_q, u_fft.g_stage[4].u_stage.line_valid_q[0],
    u_fft.g_stage[4].u_stage.line_valid_q[1],
    u_fft.g_stage[3].u_stage.result_valid_q, u_fft.g_stage[3].u_stage.part_valid_q,
    u_fft.g_stage[3].u_stage.op_valid_q, u_fft.g_stage[3].u_stage.line_valid_q[0],
    u_fft.g_stage[3].u_stage.line_valid_q[1], u_fft.g_stage[3].u_stage.line_valid_q[2],
    u_fft.g_stage[3].u_stage.line_valid_q[3],
    u_fft.g_stage[2].u_stage.result_valid_q, u_fft.g_stage[2].u_stage.part_valid_q,
    u_fft.g_stage[2].u_stage.op_valid_q, u_fft.g_stage[2].u_stage.line_valid_q[0],
    u_fft.g_stage[2].u_stage.line_valid_q[1], u_fft.g_stage[2].u_stage.line_valid_q[2],
    u_fft.g_stage[2].u_stage.line_valid_q[3], u_fft.g_stage[2].u_stage.line_valid_q[4],
    u_fft.g_stage[2].u_stage.line_valid_q[5], u_fft.g_stage[2].u_stage.line_valid_q[6],
    u_fft.g_stage[2].u_stage.line_valid_q[7], u_fft.in_valid_q
  };

  assign tags[0]  = u_fft.in_tag_q;
  assign tags[1]  = u_fft.g_stage[2].u_stage.op_tag_q;
  assign tags[2]  = u_fft.g_stage[2].u_stage.part_tag_q;
  assign tags[3]  = u_fft.g_stage[2].u_stage.result_tag_q;
  assign tags[4]  = u_fft.g_stage[3].u_stage.op_tag_q;
  assign tags[5]  = u_fft.g_stage[3].u_stage.part_tag_q;
  assign tags[6]  = u_fft.g_stage[3].u_stage.result_tag_q;
  assign tags[7]  = u_fft.g_stage[4].u_stage.op_tag_q;
  assign tags[8]  = u_fft.g_stage[4].u_stage.part_tag_q;
  assign tags[9]  = u_fft.g_stage[4].u_stage.result_tag_q;
  assign tags[10] = u_fft.g_stage[5].u_stage.op_tag_q;
  assign tags[11] = u_fft.g_stage[5].u_stage.part_tag_q;
  assign tags[12] = u_fft.g_stage[5].u_stage.result_tag_q;

  // Delays passed by each tag register
  always_comb begin
    for (int q = 0; q < TagLen; q++) begin
      tag_offsets[q] = q == 0 ? 4'd0 : q < 4 ? 4'd8 : q < 7 ? 4'd12 : q < 10 ? 4'd14 : 4'd15;
    end
  end

  always_comb begin
    hist_count = '0;
    for (int j = 0; j < HistLen; j++) begin
      hist_count = hist_count + 8'(hist[j]);
    end
  end

  assign count   = u_fft.in_count_q[3:0];
  assign restart = u_fft.flushing_q && u_fft.pipe_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (job_start_i || abort_i || restart) begin
      since_q <= '0;
    end else if (u_fft.tick && since_q != 4'(TagLen)) begin
      since_q <= since_q + 4'd1;
    end
  end

  // Positions in the job, as branch and point, of the check's counters and of
  // the next point to leave the pipeline and to enter it
  logic [FlatW-1:0] in_flat;
  logic [FlatW-1:0] out_flat;
  logic [FlatW-1:0] emit_flat;
  logic [FlatW-1:0] accept_flat;
  logic [3:0] emit_point;
  logic [3:0] accept_point;
  logic [7:0] frames;

  assign in_flat      = {u_check.in_branch_q, u_check.in_point_q[3:0]};
  assign out_flat     = {u_check.out_branch_q, u_check.out_point_q[3:0]};
  assign emit_flat    = out_flat + FlatW'(u_fft.out_count_q);
  assign accept_flat  = emit_flat + FlatW'(u_fft.pipe_count_q);
  assign emit_point   = emit_flat[3:0];
  assign accept_point = accept_flat[3:0];
  assign frames       = (8'(emit_point) + u_fft.pipe_count_q + 8'd15) >> 4;

  // Size and idle state
  `MRJ_PROVE(HelpSize,
             !rst_ni || (u_fft.size_q == u_check.size_q &&
                 (u_check.job_on_q ? u_fft.size_q == FFT_16 : u_fft.size_q inside {FFT_16, FFT_64}) &&
                 u_fft.stage_used_q == (u_fft.size_q == FFT_16 ? 6'b111100 : 6'b111111)))
  `MRJ_PROVE(HelpIdle,
             !rst_ni || u_check.job_on_q || (u_fft.buf_count_q == '0 && u_fft.pipe_count_q == '0 &&
                 u_fft.out_count_q == '0 && u_fft.frame_count_q == '0 && !u_fft.flushing_q &&
                 u_fft.in_count_q == '0 && u_fft.wait_count_q == '0 && hist == '0 &&
                 in_flat == '0 && out_flat == '0 && !u_check.in_pass_q && !u_check.pass_in_q))
  `MRJ_PROVE(HelpPoints,
             !rst_ni || (u_check.in_point_q < 6'd16 && u_check.out_point_q < 6'd16 &&
                 u_fft.in_count_q < 6'd16))
  `MRJ_PROVE(HelpWait, !rst_ni || u_fft.wait_count_q <= 3'd4)

  // Pipeline
  `MRJ_PROVE(HelpPipe, !rst_ni || u_fft.pipe_count_q == hist_count)
  `MRJ_PROVE(HelpRestart, !rst_ni || !restart || count == 4'd12)
  `MRJ_PROVE(HelpCount, !rst_ni || (u_fft.flushing_q ? accept_point == '0 : count == accept_point))
  `MRJ_PROVE(HelpFlushIn, !rst_ni || !u_fft.flushing_q || !hist[0])
  `MRJ_PROVE(HelpEmit,
             !rst_ni || ((!hist[HistLen-1] || count - 4'(HistLen) == emit_point) &&
                 (emit_point == '0 || hist[HistLen-1])))
  `MRJ_PROVE(HelpSinceMax, !rst_ni || since_q <= 4'(TagLen))
  `MRJ_PROVE(HelpSinceLast, !rst_ni || since_q == 4'(TagLen) || !hist[HistLen-1])

  for (genvar j = 0; j + 1 < HistLen; j++) begin : g_hist
    `MRJ_PROVE(HelpFrame, !rst_ni || count - 4'(j + 1) == '0 || hist[j] == hist[j+1])
    `MRJ_PROVE(HelpSince, !rst_ni || since_q > 4'(j < TagLen ? j : TagLen - 1) || !hist[j])
    if (j < TagLen) begin : g_tag
      `MRJ_PROVE(HelpTag,
                 !rst_ni || since_q <= 4'(j) || tags[j][3:0] == count - 4'(j + 1) - tag_offsets[j])
    end
  end

  // Input buffer, with the check's input position
  `MRJ_PROVE(HelpInFlat, !rst_ni || in_flat == accept_flat + FlatW'(u_fft.buf_count_q))
  `MRJ_PROVE(HelpInPass, !rst_ni || u_check.in_pass_q == (in_flat != '0))
  `MRJ_PROVE(HelpPassBuf, !rst_ni || !u_check.in_pass_q || u_fft.buf_count_q != '0)
  `MRJ_PROVE(HelpBuf,
             !rst_ni || (u_fft.buf_count_q <= 2'd2 &&
                 u_fft.buf_wptr_q == (u_fft.buf_rptr_q ^ (u_fft.buf_count_q == 2'd1))))
  `MRJ_PROVE(HelpBufHead,
             !rst_ni || u_fft.buf_count_q == '0 || (
                 u_fft.buf_mem_q[u_fft.buf_rptr_q].first == (accept_point == 4'd0) &&
                 u_fft.buf_mem_q[u_fft.buf_rptr_q].last == (accept_point == 4'd15) &&
                 u_fft.buf_mem_q[u_fft.buf_rptr_q].branch == accept_flat[FlatW-1:4] &&
                 u_fft.buf_mem_q[u_fft.buf_rptr_q].pass_last == (accept_flat[FlatW-1:4] == '1)))
  `MRJ_PROVE(HelpBufNext,
             !rst_ni || u_fft.buf_count_q != 2'd2 || (
                 u_fft.buf_mem_q[!u_fft.buf_rptr_q].first == (accept_point == 4'd15) &&
                 u_fft.buf_mem_q[!u_fft.buf_rptr_q].last == (accept_point == 4'd14) &&
                 u_fft.buf_mem_q[!u_fft.buf_rptr_q].branch == BranchW'((accept_flat + FlatW'(1)) >> 4) &&
                 u_fft.buf_mem_q[!u_fft.buf_rptr_q].pass_last ==
                     (BranchW'((accept_flat + FlatW'(1)) >> 4) == '1)))

  // Output buffer and frame information
  `MRJ_PROVE(HelpOut,
             !rst_ni || (u_fft.out_count_q <= 2'd2 &&
                 u_fft.out_wptr_q == (u_fft.out_rptr_q ^ (u_fft.out_count_q == 2'd1))))
  `MRJ_PROVE(HelpOutNext,
             !rst_ni || u_fft.out_count_q != 2'd2 || (
                 u_fft.out_mem_q[!u_fft.out_rptr_q].pos == 6'((out_flat + FlatW'(1)) & 15) &&
                 u_fft.out_mem_q[!u_fft.out_rptr_q].last == (out_flat[3:0] == 4'd14) &&
                 u_fft.out_mem_q[!u_fft.out_rptr_q].branch == BranchW'((out_flat + FlatW'(1)) >> 4) &&
                 u_fft.out_mem_q[!u_fft.out_rptr_q].pass_last ==
                     (BranchW'((out_flat + FlatW'(1)) >> 4) == '1)))
  `MRJ_PROVE(HelpFrames,
             !rst_ni || (u_fft.frame_count_q == 3'(frames) &&
                 u_fft.frame_wptr_q == u_fft.frame_rptr_q + 2'(u_fft.frame_count_q)))
  `MRJ_PROVE(HelpPassIn, !rst_ni || u_check.pass_in_q == (out_flat > in_flat))

  for (genvar i = 0; i < 4; i++) begin : g_frame
    `MRJ_PROVE(HelpFrameInfo,
               !rst_ni || 3'(i) >= u_fft.frame_count_q || (
                   u_fft.frame_mem_q[u_fft.frame_rptr_q + 2'(i)].branch ==
                       emit_flat[FlatW-1:4] + BranchW'(i) &&
                   u_fft.frame_mem_q[u_fft.frame_rptr_q + 2'(i)].pass_last ==
                       (emit_flat[FlatW-1:4] + BranchW'(i) == '1)))
  end

  // Input stalls. A full output buffer follows a refused output, so without
  // one only a drain can hold the input, and it holds the first two points of
  // a pass.
  `MRJ_PROVE(HelpOutFull, !rst_ni || u_fft.out_count_q != 2'd2 || u_check.out_refused_q[0])
  `MRJ_PROVE(HelpBufFull,
             !rst_ni || u_fft.buf_count_q != 2'd2 || u_check.out_refused_q[1] || in_flat == FlatW'(2))
  `MRJ_PROVE(HelpFlushBuf, !rst_ni || !u_fft.flushing_q || in_flat == FlatW'(u_fft.buf_count_q))
  `MRJ_PROVE(HelpHeld, !rst_ni || !u_check.in_held_q || u_fft.buf_count_q != '0)

  // Drain bound. An own cycle of a drain either ticks, two of them per point
  // at most, or empties a full output buffer.
  logic [7:0] drain_left;

  assign drain_left = (u_fft.flushing_q && count != '0 ? 8'd2 * (8'd16 - 8'(count)) : 8'd0) +
                      8'(u_fft.out_count_q == 2'd2) + 8'(u_fft.buf_count_q == 2'd2);

  `MRJ_PROVE(HelpDrainHeld, !rst_ni || u_check.drain_q == '0 || u_check.in_held_q)
  `MRJ_PROVE(HelpDrain,
             !rst_ni || u_check.drain_q == '0 || 8'(u_check.drain_q) + drain_left <= 8'd39)

  // Latency bound. We mark the last point of a pass in the pipeline and count
  // the own cycles it still needs: its place in the input buffer, the ticks
  // to the output, the wait before a drain and the output buffer.
  logic [HistLen-1:0] mark_q;
  logic mark_in;
  logic [7:0] ahead;
  logic [7:0] mark_rank;
  logic [7:0] mark_left;
  logic [7:0] wait_left;
  logic [7:0] pass_left;

  assign mark_in = u_fft.accept && u_fft.head_point.last && u_fft.head_point.pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else if (job_start_i || abort_i) begin
      mark_q <= '0;
    end else if (u_fft.tick) begin
      mark_q <= {mark_q[HistLen-2:0], mark_in};
    end
  end

  always_comb begin
    logic seen;
    seen      = 1'b0;
    mark_rank = '0;
    mark_left = '0;
    for (int j = 0; j < HistLen; j++) begin
      seen      = seen || mark_q[j];
      mark_rank = mark_rank + 8'(seen && hist[j]);
      if (mark_q[j]) begin
        mark_left = 8'(HistLen - j);
      end
    end
  end

  assign ahead = 8'd128 - 8'(out_flat);
  assign wait_left = u_fft.flushing_q || u_fft.buf_count_q != '0 ? 8'd0 :
                     8'd4 - 8'(u_fft.wait_count_q);
  assign pass_left =
      ahead <= 8'(u_fft.out_count_q) ? ahead :
      mark_q != '0 ? mark_left + 8'd2 + wait_left + 8'(u_fft.out_count_q == 2'd2) :
      ahead - 8'(u_fft.out_count_q) - u_fft.pipe_count_q + 8'd34 + 8'(u_fft.out_count_q == 2'd2);

  `MRJ_PROVE(HelpMarkOne, !rst_ni || (mark_q & (mark_q - 1'b1)) == '0)
  `MRJ_PROVE(HelpMarkValid, !rst_ni || (mark_q & ~hist) == '0)
  `MRJ_PROVE(HelpMark,
             !rst_ni || (mark_q != '0) == (u_check.pass_in_q && ahead > 8'(u_fft.out_count_q) &&
                 ahead <= 8'(u_fft.out_count_q) + u_fft.pipe_count_q))
  `MRJ_PROVE(HelpMarkRank, !rst_ni || mark_q == '0 || ahead == 8'(u_fft.out_count_q) + mark_rank)
  `MRJ_PROVE(HelpLatency,
             !rst_ni || !u_check.pass_in_q || 8'(u_check.latency_q) + pass_left <= 8'd39)
`endif

  logic unused_outputs;

  assign unused_outputs = ^{idle, formal_first_q};

endmodule
