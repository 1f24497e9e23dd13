// Radix-2 single-path delay-feedback FFT of 16, 32 or 64 points, with outputs
// in bit-reversed order. The whole pipeline moves one step (a tick) for every
// point taken from a small input buffer, so gaps in the input simply hold it. When the input stops at
// a frame boundary, the pipeline pushes empty points on its own until the last
// frame has left, then restarts its frame count so that the next frame can
// enter at once. sat_o is set once a stage has saturated an output since the
// job start, and cleared at a job start or abort.

`include "mrj_assert.svh"

module mrj_fft
  import mrj_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  job_desc_t job_i,
    input  logic      job_start_i,
    input  logic      abort_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  fft_in_t   in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output fft_out_t  out_o,
    output logic      sat_o,
    output logic      idle_o
);

  localparam int unsigned NumStages = $clog2(MaxFft);
  localparam int unsigned InShift = FftW - CohW - 1;
  localparam int unsigned CountW = 8;
  // A flush that has started holds a new frame until its own empty frame is
  // complete, so we let short gaps between frames pass before starting one.
  localparam int unsigned FlushWait = 4;
  localparam int unsigned FlushWaitW = $clog2(FlushWait + 1);
  localparam int unsigned FrameDepth = 4;
  localparam int unsigned FramePtrW = $clog2(FrameDepth);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned InDepth = 2;

  typedef struct packed {
    logic [BranchW-1:0] branch;
    logic [FftExpW-1:0] exp;
    logic               pass_last;
  } frame_info_t;

  fft_size_e size_q;
  logic unused_job;
  logic unused_flags;
  logic [FftPosW-1:0] frame_mask;
  logic clear;

  fft_in_t buf_mem_q[InDepth];
  fft_in_t head_point;
  logic buf_wptr_q, buf_rptr_q;
  logic [1:0] buf_count_d, buf_count_q;
  logic buf_push;
  logic buf_valid;

  logic accept;
  logic dummy;
  logic tick;
  logic room;
  logic at_boundary;
  logic flush_start;
  logic emit;
  logic emit_last;

  logic [FftPosW-1:0] in_count_d, in_count_q;
  logic flushing_d, flushing_q;
  logic [FlushWaitW-1:0] wait_count_d, wait_count_q;
  logic [CountW-1:0] pipe_count_d, pipe_count_q;

  logic in_valid_q;
  logic [FftPosW-1:0] in_tag_q;
  logic signed [CohW-1:0] in_re_q, in_im_q;

  logic [NumStages-1:0] stage_used_d, stage_used_q;
  logic [NumStages:0] stage_valid;
  logic [FftPosW-1:0] stage_tag[NumStages+1];
  logic signed [FftW-1:0] stage_re[NumStages+1];
  logic signed [FftW-1:0] stage_im[NumStages+1];
  logic [NumStages-1:0] stage_sat;
  logic sat_d, sat_q;

  frame_info_t frame_mem_q[FrameDepth];
  logic [FramePtrW-1:0] frame_wptr_q, frame_rptr_q;
  logic [FramePtrW:0] frame_count_d, frame_count_q;
  logic frame_push;
  logic frame_pop;

  fft_out_t out_mem_q[OutDepth];
  fft_out_t out_entry;
  logic out_wptr_q, out_rptr_q;
  logic [1:0] out_count_d, out_count_q;
  logic out_push;
  logic out_pop;

  // Job size and the stages it uses, the last log2 N of them
  always_comb begin
    for (int unsigned s = 0; s < NumStages; s++) begin
      stage_used_d[s] = MaxFft >> s <= fft_points(job_i.fft_size);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= FFT_64;
      stage_used_q <= '1;
    end else if (job_start_i) begin
      size_q <= job_i.fft_size;
      stage_used_q <= stage_used_d;
    end
  end

  assign unused_job   = ^job_i;
  assign unused_flags = head_point.first ^ head_point.last;

  always_comb begin
    unique case (size_q)
      FFT_16:  frame_mask = FftPosW'(15);
      FFT_32:  frame_mask = FftPosW'(31);
      default: frame_mask = FftPosW'(63);
    endcase
  end

  assign clear = job_start_i || abort_i;

  // Input buffer, so that the tick, which enables every pipeline flop, comes
  // from flops alone
  assign in_ready_o = buf_count_q != 2'(InDepth) && !clear;
  assign buf_push = in_valid_i && in_ready_o;
  assign buf_valid = buf_count_q != '0;
  assign head_point = buf_mem_q[buf_rptr_q];

  always_comb begin
    buf_count_d = buf_count_q + 2'(buf_push) - 2'(accept);
    if (clear) begin
      buf_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wptr_q  <= 1'b0;
      buf_rptr_q  <= 1'b0;
      buf_count_q <= '0;
    end else begin
      buf_count_q <= buf_count_d;
      if (clear) begin
        buf_wptr_q <= 1'b0;
        buf_rptr_q <= 1'b0;
      end else begin
        if (buf_push) begin
          buf_wptr_q <= !buf_wptr_q;
        end
        if (accept) begin
          buf_rptr_q <= !buf_rptr_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      buf_mem_q[buf_wptr_q] <= in_i;
    end
  end

  // Tick control
  assign room = out_count_q < 2'(OutDepth);
  assign at_boundary = in_count_q == '0;
  assign accept = buf_valid && room && (!flushing_q || at_boundary);
  assign flush_start = !buf_valid && at_boundary && wait_count_q == FlushWaitW'(FlushWait);
  assign dummy = room && !accept && pipe_count_q != '0 && (flushing_q || flush_start);
  assign tick = accept || dummy;

  always_comb begin
    in_count_d   = in_count_q;
    flushing_d   = flushing_q;
    wait_count_d = wait_count_q;
    pipe_count_d = pipe_count_q + CountW'(accept) - CountW'(emit);

    if (tick) begin
      in_count_d = (in_count_q + 1'b1) & frame_mask;
    end

    if (accept) begin
      flushing_d = 1'b0;
    end else if (dummy) begin
      flushing_d = 1'b1;
    end

    // The pipeline holds nothing more, so the frame count can start over
    if (flushing_q && pipe_count_q == '0) begin
      in_count_d = '0;
      flushing_d = 1'b0;
    end

    if (buf_valid || !at_boundary || pipe_count_q == '0 || flushing_q) begin
      wait_count_d = '0;
    end else if (wait_count_q != FlushWaitW'(FlushWait)) begin
      wait_count_d = wait_count_q + 1'b1;
    end

    if (clear) begin
      in_count_d   = '0;
      flushing_d   = 1'b0;
      wait_count_d = '0;
      pipe_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q   <= '0;
      flushing_q   <= 1'b0;
      wait_count_q <= '0;
      pipe_count_q <= '0;
    end else begin
      in_count_q   <= in_count_d;
      flushing_q   <= flushing_d;
      wait_count_q <= wait_count_d;
      pipe_count_q <= pipe_count_d;
    end
  end

  // Input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_tag_q   <= '0;
    end else if (clear) begin
      in_valid_q <= 1'b0;
    end else if (tick) begin
      in_valid_q <= accept;
      in_tag_q   <= in_count_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_re_q <= head_point.re;
      in_im_q <= head_point.im;
    end
  end

  assign stage_valid[0] = in_valid_q;
  assign stage_tag[0] = in_tag_q;
  assign stage_re[0] = FftW'(in_re_q) <<< InShift;
  assign stage_im[0] = FftW'(in_im_q) <<< InShift;

  // Stages. The first stage in use takes the input register, so that an unused
  // stage adds no logic to the path of the next one.
  for (genvar s = 0; s < NumStages; s++) begin : g_stage
    localparam int unsigned Delay = (MaxFft / 2) >> s;

    logic first;
    logic in_valid;
    logic [FftPosW-1:0] in_tag;
    logic signed [FftW-1:0] in_re, in_im;

    if (s == 0) begin : g_input
      assign first = 1'b1;
    end else begin : g_chain
      assign first = !stage_used_q[s-1];
    end

    assign in_valid = first ? stage_valid[0] : stage_valid[s];
    assign in_tag = first ? stage_tag[0] : stage_tag[s];
    assign in_re = first ? stage_re[0] : stage_re[s];
    assign in_im = first ? stage_im[0] : stage_im[s];

    mrj_fft_stage #(
        .Delay   (Delay),
        .ZeroLsbs(s == 0 ? InShift : 0)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .tick_i     (tick),
        .clear_i    (clear),
        .used_i     (stage_used_q[s]),
        .in_valid_i (in_valid),
        .in_tag_i   (in_tag),
        .in_re_i    (in_re),
        .in_im_i    (in_im),
        .out_valid_o(stage_valid[s+1]),
        .out_tag_o  (stage_tag[s+1]),
        .out_re_o   (stage_re[s+1]),
        .out_im_o   (stage_im[s+1]),
        .sat_o      (stage_sat[s])
    );
  end

  // Saturation of any stage in the job, sticky until the next job start or abort
  always_comb begin
    sat_d = sat_q || (|stage_sat);
    if (clear) begin
      sat_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= sat_d;
    end
  end

  assign sat_o = sat_q;

  // Frame information, written with the first point and read with the last output
  assign emit = tick && stage_valid[NumStages];
  assign emit_last = (stage_tag[NumStages] & frame_mask) == frame_mask;
  assign frame_push = accept && at_boundary;
  assign frame_pop = emit && emit_last;

  always_comb begin
    frame_count_d = frame_count_q + (FramePtrW + 1)'(frame_push) - (FramePtrW + 1)'(frame_pop);
    if (clear) begin
      frame_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_wptr_q  <= '0;
      frame_rptr_q  <= '0;
      frame_count_q <= '0;
    end else begin
      frame_count_q <= frame_count_d;
      if (clear) begin
        frame_wptr_q <= '0;
        frame_rptr_q <= '0;
      end else begin
        if (frame_push) begin
          frame_wptr_q <= frame_wptr_q + 1'b1;
        end
        if (frame_pop) begin
          frame_rptr_q <= frame_rptr_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_push) begin
      frame_mem_q[frame_wptr_q] <= '{
          branch: head_point.branch,
          exp: head_point.exp,
          pass_last: head_point.pass_last
      };
    end
  end

  // Output buffer
  always_comb begin
    out_entry.re = stage_re[NumStages];
    out_entry.im = stage_im[NumStages];
    out_entry.pos = stage_tag[NumStages] & frame_mask;
    out_entry.branch = frame_mem_q[frame_rptr_q].branch;
    out_entry.exp = frame_mem_q[frame_rptr_q].exp;
    out_entry.last = emit_last;
    out_entry.pass_last = frame_mem_q[frame_rptr_q].pass_last;
  end

  assign out_push = emit;
  assign out_pop  = out_valid_o && out_ready_i;

  always_comb begin
    out_count_d = out_count_q + 2'(out_push) - 2'(out_pop);
    if (clear) begin
      out_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wptr_q  <= 1'b0;
      out_rptr_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_d;
      if (clear) begin
        out_wptr_q <= 1'b0;
        out_rptr_q <= 1'b0;
      end else begin
        if (out_push) begin
          out_wptr_q <= !out_wptr_q;
        end
        if (out_pop) begin
          out_rptr_q <= !out_rptr_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_mem_q[out_wptr_q] <= out_entry;
    end
  end

  assign out_valid_o = out_count_q != '0;
  assign out_o = out_mem_q[out_rptr_q];
  assign idle_o = buf_count_q == '0 && pipe_count_q == '0 && out_count_q == '0;

  // Handshakes
  `MRJ_ASSERT_STABLE(out_stable_a, out_valid_o, out_ready_i || clear, out_o)
  `MRJ_ASSERT_KNOWN(in_ready_known_a, in_ready_o)
  `MRJ_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `MRJ_ASSERT_KNOWN(idle_known_a, idle_o)
  `MRJ_ASSERT_KNOWN(sat_known_a, sat_o)
  `MRJ_ASSERT_KNOWN(in_known_a, in_valid_i ? in_i : '0)
  `MRJ_ASSERT_KNOWN(out_known_a, out_valid_o ? out_o : '0)

  // Frames arrive whole and in step with the count
  `MRJ_ASSERT(first_in_step_a, accept |-> head_point.first == at_boundary)
  `MRJ_ASSERT(last_in_step_a, accept |-> head_point.last == (in_count_q == frame_mask))

  // Counters and buffers
  `MRJ_ASSERT(out_no_overflow_a, out_push |-> out_count_q < 2'(OutDepth) || out_pop)
  `MRJ_ASSERT(pipe_no_underflow_a, emit |-> pipe_count_q != '0)
  `MRJ_ASSERT(frame_no_overflow_a, frame_push |-> frame_count_q < (FramePtrW + 1)'(FrameDepth))
  `MRJ_ASSERT(frame_no_underflow_a, emit |-> frame_count_q != '0)
  `MRJ_ASSERT(idle_empty_a, idle_o |-> frame_count_q == '0)
  `MRJ_ASSERT(abort_idle_a, abort_i |=> idle_o)

  // Flush cases
  `MRJ_COVER(flush_c, dummy)
  `MRJ_COVER(flush_held_input_c, buf_valid && flushing_q && !at_boundary)
  `MRJ_COVER(flush_joined_c, accept && flushing_q)
  `MRJ_COVER(flush_restart_c, flushing_q && pipe_count_q == '0)
  `MRJ_COVER(output_full_c, buf_valid && !room)

`ifdef MRJ_ASSERTIONS_ON
  // Outputs leave in position order
  logic [FftPosW-1:0] check_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pos_q <= '0;
    end else if (clear) begin
      check_pos_q <= '0;
    end else if (emit) begin
      check_pos_q <= (check_pos_q + 1'b1) & frame_mask;
    end
  end

  `MRJ_ASSERT(out_in_order_a, emit |-> out_entry.pos == check_pos_q)
`endif

endmodule
