// Replay timing of mrj_capture, counted from the ready handshake and each dump

`include "mrj_formal.svh"

module mrj_fe_capture_checks
  import mrj_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input job_desc_t job_i,
    input logic      job_start_i,
    input logic      abort_i,
    input logic      pass_valid_i,
    input logic      pass_ready_i,
    input logic      cap_start_i,
    input logic      cap_busy_i,
    input logic      line_ready_i,
    input logic      acc_ready_i,
    input logic      dump_done_i,
    input rep_t      rep_i
);

  localparam int unsigned RepDelay = 4;

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_WAIT,
    TRACK_RUN,
    TRACK_HOLD
  } track_state_e;

  logic restart;
  logic go;
  logic resume;
  logic kick;

  assign restart = job_start_i || abort_i;

  // Pass tracker
  track_state_e state_d, state_q;
  logic [SegCountW-1:0] seg_d, seg_q;
  logic [SegLenW-1:0] count_d, count_q;
  logic last_d, last_q;
  logic [RepDelay-1:0] kick_d, kick_q;
  logic streaming_d, streaming_q;
  logic cap_busy_q;
  logic cap_start_q;

  assign go     = (state_q == TRACK_WAIT) && line_ready_i && acc_ready_i;
  assign resume = (state_q == TRACK_HOLD) && dump_done_i && !last_q;
  assign kick   = (go || resume) && !restart;

  always_comb begin
    state_d     = state_q;
    seg_d       = seg_q;
    count_d     = count_q;
    last_d      = last_q;
    kick_d      = {kick_q[RepDelay-2:0], kick};
    streaming_d = rep_i.valid && !rep_i.seg_last;

    unique case (state_q)
      TRACK_IDLE: begin
        if (pass_valid_i) begin
          state_d = TRACK_WAIT;
          seg_d   = '0;
        end
      end
      TRACK_WAIT: begin
        if (go) begin
          state_d = TRACK_RUN;
        end
      end
      TRACK_RUN: begin
        if (rep_i.valid && rep_i.seg_last) begin
          state_d = TRACK_HOLD;
          last_d  = rep_i.pass_last;
          seg_d   = seg_q + SegCountW'(1);
        end
      end
      default: begin
        if (dump_done_i) begin
          state_d = last_q ? TRACK_IDLE : TRACK_RUN;
        end
      end
    endcase

    if (rep_i.valid) begin
      count_d = rep_i.seg_last ? '0 : count_q + SegLenW'(1);
    end

    if (restart) begin
      state_d     = TRACK_IDLE;
      count_d     = '0;
      kick_d      = '0;
      streaming_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= TRACK_IDLE;
      seg_q       <= '0;
      count_q     <= '0;
      last_q      <= 1'b0;
      kick_q      <= '0;
      streaming_q <= 1'b0;
      cap_busy_q  <= 1'b0;
      cap_start_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      seg_q       <= seg_d;
      count_q     <= count_d;
      last_q      <= last_d;
      kick_q      <= kick_d;
      streaming_q <= streaming_d;
      cap_busy_q  <= cap_busy_i;
      cap_start_q <= cap_start_i;
    end
  end

  // Neighbours
  `MRJ_ASSUME(CapPassOnlyWhenReady, !rst_ni || !pass_valid_i || pass_ready_i)
  `MRJ_ASSUME(CapDumpOnlyInHold, !rst_ni || !dump_done_i || state_q == TRACK_HOLD)

  // The first sample of a segment leaves four cycles after the handshake or the dump
  `MRJ_PROVE(CapSampleAfterKick, !rst_ni || !kick_q[RepDelay-1] || rep_i.valid)

  // Samples of a segment follow each other, and only there
  `MRJ_PROVE(CapSegmentUnbroken, !rst_ni || !streaming_q || rep_i.valid)
  `MRJ_PROVE(CapSampleInSegment, !rst_ni || !rep_i.valid || streaming_q || kick_q[RepDelay-1])

  // M samples a segment, the last of segment L ends the pass. A sample that
  // meets a restart is dropped by wipe-off, and job_i may already be the next job.
  `MRJ_PROVE(
      CapSegmentLength,
      !rst_ni || !rep_i.valid || restart || (rep_i.seg_last == (count_q == job_i.seg_len - SegLenW'(1))))
  `MRJ_PROVE(
      CapPassLast,
      !rst_ni || !rep_i.valid || !rep_i.seg_last || restart || (rep_i.pass_last == (seg_q == job_i.seg_count - SegCountW'(1))))
  `MRJ_PROVE(CapFlagsNeedSample, !rst_ni || rep_i.valid || (!rep_i.seg_last && !rep_i.pass_last))

  // Ready exactly between passes, so from the cycle after the last dump
  `MRJ_PROVE(CapReadyBetweenPasses, !rst_ni || (pass_ready_i == (state_q == TRACK_IDLE)))

  // A capture becomes busy only through its start command
  `MRJ_PROVE(CapBusyByStart, !rst_ni || !cap_busy_i || cap_busy_q || cap_start_q)

endmodule
