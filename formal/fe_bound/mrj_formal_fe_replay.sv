// Replay harness: capture and wipe-off under pass commands, with the code
// generator's line and corr's claim and dumps as free inputs within their rules.
// The proof is a k-induction, so the helpers below tie the checkers' trackers
// to the capture's counters and read pipeline.

`include "mrj_formal.svh"

module mrj_formal_fe_replay
  import mrj_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    job_start_i,
    input logic                    abort_i,
    input job_desc_t               job_next_i,
    input logic                    pass_valid_i,
    input pass_cmd_t               pass_i,
    input logic                    others_ready_i,
    input logic                    line_ready_i,
    input logic                    acc_ready_i,
    input logic                    dump_done_i,
    input logic                    sample_valid_i,
    input logic      [SampleW-1:0] sample_i,
    input logic                    cap_start_i,
    input logic      [CapLenW-1:0] cap_len_i
);

  `MRJ_RESET_FIRST

  // Job descriptor, held from the job start
  job_desc_t job_q;
  job_desc_t job;
  logic      job_on_q;
  logic      restart;

  assign restart = job_start_i || abort_i;
  assign job     = job_start_i ? job_next_i : job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q    <= '0;
      job_on_q <= 1'b0;
    end else if (job_start_i) begin
      job_q    <= job_next_i;
      job_on_q <= 1'b1;
    end else if (abort_i) begin
      job_on_q <= 1'b0;
    end
  end

  `MRJ_ASSUME(JobSegments,
              !job_start_i || (job_next_i.seg_count != '0 && 32'(job_next_i.seg_count) <= MaxSegs))
  `MRJ_ASSUME(
      JobSegLen,
      !job_start_i || (32'(job_next_i.seg_len) >= MinSegLen && 32'(job_next_i.seg_len) <= MaxSegLen))

  // Units under proof
  cap_status_t             cap_status;
  logic                    capture_ready;
  logic                    wipeoff_ready;
  logic                    pass_fire;
  rep_t                    rep;
  mix_t                    mix;
  logic        [StepW-1:0] step;
  logic                    capture_idle;
  logic                    wipeoff_idle;

  // Passes only in a job, never beside a capture
  assign pass_fire = pass_valid_i && capture_ready && wipeoff_ready && others_ready_i &&
                     job_on_q && !restart && !cap_status.busy;

  // A job starts after the previous one has ended, so with the replay idle
  `MRJ_ASSUME(StartWhenIdle, !job_start_i || (capture_ready && !abort_i))

  `MRJ_ASSUME(CaptureOutsideJob,
              !cap_start_i || (!job_on_q && !job_start_i && !abort_i && !cap_status.busy))
  `MRJ_ASSUME(CaptureLength, !cap_start_i || (cap_len_i != '0 && 32'(cap_len_i) <= CapSamples))

  mrj_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job),
      .job_start_i   (job_start_i),
      .abort_i       (abort_i),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .cap_start_i   (cap_start_i),
      .cap_len_i     (cap_len_i),
      .cap_status_o  (cap_status),
      .pass_valid_i  (pass_fire),
      .pass_ready_o  (capture_ready),
      .pass_i        (pass_i),
      .line_ready_i  (line_ready_i),
      .acc_ready_i   (acc_ready_i),
      .rep_o         (rep),
      .dump_done_i   (dump_done_i),
      .idle_o        (capture_idle)
  );

  mrj_wipeoff u_wipeoff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (job),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .pass_ready_o(wipeoff_ready),
      .pass_valid_i(pass_fire),
      .pass_i      (pass_i),
      .rep_i       (rep),
      .mix_o       (mix),
      .step_o      (step),
      .idle_o      (wipeoff_idle)
  );

  // Checks
  mrj_fe_capture_checks u_capture_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (job),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .pass_valid_i(pass_fire),
      .pass_ready_i(capture_ready),
      .cap_start_i (cap_start_i),
      .cap_busy_i  (cap_status.busy),
      .line_ready_i(line_ready_i),
      .acc_ready_i (acc_ready_i),
      .dump_done_i (dump_done_i),
      .rep_i       (rep)
  );

  mrj_fe_wipeoff_checks u_wipeoff_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .pass_ready_i(wipeoff_ready),
      .rep_i       (rep),
      .mix_i       (mix),
      .step_i      (step)
  );

  mrj_fe_replay_checks u_replay_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .pass_valid_i(pass_fire),
      .pass_i      (pass_i),
      .line_ready_i(line_ready_i),
      .acc_ready_i (acc_ready_i),
      .dump_done_i (dump_done_i),
      .mix_i       (mix),
      .step_i      (step)
  );

  // Induction helpers. The reader does not see the enum constants of the
  // units and checkers, so we compare their encodings.
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateWait = 2'd1;
  localparam logic [1:0] StateRun = 2'd2;
  localparam logic [1:0] StateHold = 2'd3;

  logic [1:0] replay_state;
  logic [1:0] track_state;
  logic [1:0] slot_state;
  logic [SegLenW-1:0] seg_len;
  logic [SegCountW-1:0] seg_count;
  logic [SegLenW-1:0] seg_left;
  logic [SegCountW-1:0] segs_left;
  logic [SegLenW-1:0] count;
  logic [SegCountW-1:0] seg_done;
  logic [3:0] kick;
  logic slot1_valid;
  logic slot2_valid;
  logic out_valid;
  logic [SegLenW-1:0] in_flight;
  logic empty;

  assign replay_state = u_capture.rep_state_q;
  assign track_state = u_capture_checks.state_q;
  assign slot_state = u_replay_checks.state_q;
  assign seg_len = job.seg_len;
  assign seg_count = job.seg_count;
  assign seg_left = u_capture.seg_left_q;
  assign segs_left = u_capture.segs_left_q;
  assign count = u_capture_checks.count_q;
  assign seg_done = u_capture_checks.seg_q;
  assign kick = u_capture_checks.kick_q;
  assign slot1_valid = u_capture.slot1_q.valid;
  assign slot2_valid = u_capture.slot2_q.valid;
  assign out_valid = u_capture.rep_q.valid;
  assign in_flight = SegLenW'(slot1_valid) + SegLenW'(slot2_valid) + SegLenW'(out_valid);
  assign empty = !slot1_valid && !slot2_valid && !out_valid && kick == '0 &&
                 !u_capture_checks.streaming_q && count == '0;

  `MRJ_PROVE(
      HelperJob,
      !rst_ni || !job_on_q || (32'(job_q.seg_len) >= MinSegLen && 32'(job_q.seg_len) <= MaxSegLen && job_q.seg_count != '0 && 32'(job_q.seg_count) <= MaxSegs))
  `MRJ_PROVE(HelperOffJob, !rst_ni || job_on_q || track_state == StateIdle)
  `MRJ_PROVE(HelperIdle,
             !rst_ni || track_state != StateIdle || (replay_state == StateIdle && empty))
  `MRJ_PROVE(
      HelperWait,
      !rst_ni || track_state != StateWait || (replay_state == StateWait && empty && seg_done == '0 && segs_left == seg_count && seg_left == seg_len - SegLenW'(1)))
  `MRJ_PROVE(
      HelperHold,
      !rst_ni || track_state != StateHold || (replay_state == StateHold && empty && seg_left == seg_len - SegLenW'(1) && seg_done + segs_left == seg_count && seg_done != '0 && u_capture_checks.last_q == (segs_left == '0)))
  `MRJ_PROVE(
      HelperRunIssuing,
      !rst_ni || track_state != StateRun || replay_state != StateRun || (count + in_flight + seg_left == seg_len - SegLenW'(1) && seg_done + segs_left == seg_count && segs_left != '0 && !u_capture.slot1_q.seg_last && !u_capture.slot2_q.seg_last && !u_capture.rep_q.seg_last))
  `MRJ_PROVE(
      HelperRunDraining,
      !rst_ni || track_state != StateRun || replay_state != StateHold || (count + in_flight == seg_len && in_flight != '0 && seg_left == seg_len - SegLenW'(1) && seg_done + segs_left + SegCountW'(1) == seg_count))
  `MRJ_PROVE(
      HelperRunState,
      !rst_ni || track_state != StateRun || ((replay_state == StateRun || replay_state == StateHold) && seg_done < seg_count && segs_left <= seg_count && count < seg_len && seg_left < seg_len))
  `MRJ_PROVE(
      HelperHoldRange,
      !rst_ni || track_state != StateHold || (seg_done <= seg_count && segs_left < seg_count))

  // Flags of the samples in flight, and the pipeline without holes
  `MRJ_PROVE(
      HelperSlot1Flags,
      !rst_ni || !slot1_valid || (u_capture.slot1_q.seg_last == (count + SegLenW'(out_valid) + SegLenW'(slot2_valid) == seg_len - SegLenW'(1)) && u_capture.slot1_q.pass_last == (u_capture.slot1_q.seg_last && segs_left == '0)))
  `MRJ_PROVE(
      HelperSlot2Flags,
      !rst_ni || !slot2_valid || (u_capture.slot2_q.seg_last == (count + SegLenW'(out_valid) == seg_len - SegLenW'(1)) && u_capture.slot2_q.pass_last == (u_capture.slot2_q.seg_last && segs_left == '0)))
  `MRJ_PROVE(
      HelperOutFlags,
      !rst_ni || !out_valid || u_capture.rep_q.pass_last == (u_capture.rep_q.seg_last && segs_left == '0))
  `MRJ_PROVE(HelperInFlight,
             !rst_ni || !(slot1_valid || slot2_valid || out_valid) || track_state == StateRun)
  `MRJ_PROVE(HelperNoHoleOut, !rst_ni || !out_valid || u_capture.rep_q.seg_last || slot2_valid)
  `MRJ_PROVE(HelperNoHole2, !rst_ni || !slot2_valid || u_capture.slot2_q.seg_last || slot1_valid)
  `MRJ_PROVE(HelperNoHole1,
             !rst_ni || !slot1_valid || u_capture.slot1_q.seg_last || replay_state == StateRun)
  `MRJ_PROVE(HelperFill2, !rst_ni || !slot2_valid || out_valid || kick[2] || count != '0)
  `MRJ_PROVE(HelperFill1,
             !rst_ni || !slot1_valid || slot2_valid || kick[1] || count != '0 || out_valid)
  `MRJ_PROVE(
      HelperKick0,
      !rst_ni || !kick[0] || (replay_state == StateRun && !slot1_valid && !slot2_valid && !out_valid && count == '0 && seg_left == seg_len - SegLenW'(1)))
  `MRJ_PROVE(HelperKick1,
             !rst_ni || !kick[1] || (slot1_valid && !slot2_valid && !out_valid && count == '0))
  `MRJ_PROVE(HelperKick2, !rst_ni || !kick[2] || (slot2_valid && !out_valid && count == '0))
  `MRJ_PROVE(HelperKick3, !rst_ni || !kick[3] || (out_valid && count == '0))
  `MRJ_PROVE(HelperKickOne, !rst_ni || (kick & (kick - 4'd1)) == '0)
  `MRJ_PROVE(HelperStreaming,
             !rst_ni || !u_capture_checks.streaming_q || (count != '0 && track_state == StateRun))

  // Corr's view of the pass against the capture's
  `MRJ_PROVE(HelperSlotIdle, !rst_ni || ((track_state == StateIdle) == (slot_state == StateIdle)))
  `MRJ_PROVE(
      HelperSlotWait,
      !rst_ni || track_state != StateWait || slot_state == StateWait || slot_state == StateRun)
  `MRJ_PROVE(HelperSlotRun, !rst_ni || track_state != StateRun || slot_state == StateRun)
  `MRJ_PROVE(
      HelperSlotHold,
      !rst_ni || track_state != StateHold || (slot_state == StateHold && u_replay_checks.last_q == u_capture_checks.last_q) || (slot_state == StateRun && mix.valid && mix.seg_last && mix.pass_last == u_capture_checks.last_q))
  `MRJ_PROVE(HelperSlotDump, !rst_ni || slot_state != StateHold || track_state == StateHold)
  `MRJ_PROVE(
      HelperLine,
      !rst_ni || !(track_state == StateRun || track_state == StateHold) || u_replay_checks.line_ready_q)
  `MRJ_PROVE(HelperMixInRun, !rst_ni || !mix.valid || u_wipeoff_checks.rep_q.valid)

  // The end of a first segment, which takes about 40 steps at M = 32
  `MRJ_REACH(ReachSegmentEnd, rst_ni && mix.valid && mix.seg_last && !mix.pass_last)

  logic unused_outputs;

  assign unused_outputs = ^{cap_status, capture_idle, wipeoff_idle};

endmodule
