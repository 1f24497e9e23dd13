// Correlator slot rule: corr starts the reader only between fetches and while
// at most one earlier slot is unreleased. Capture and control are played as in
// corr_once, and the proof cuts every reader output to a free value.

`include "mrj_formal.svh"

module mrj_formal_corr_slot
  import mrj_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      job_start_i,
    input logic      abort_i,
    input job_desc_t job_next_i,
    input logic      pass_valid_i,
    input logic      sample_i,
    input logic      seg_last_i,
    input logic      stale_i,
    input logic      stale_last_i,
    input logic      rd_cmd_valid_i,
    input logic      fft_ready_i
);

  localparam int unsigned SegIdxW = $clog2(MaxSegs);

  typedef enum logic [1:0] {
    ENV_IDLE,
    ENV_WAIT,
    ENV_RUN,
    ENV_HOLD
  } env_state_e;

  `MRJ_RESET_FIRST

  // Job descriptor, held from the job start
  job_desc_t job_q;
  job_desc_t job;
  logic      job_on_q;
  logic      restart;
  logic      restart_q;

  assign restart = job_start_i || abort_i;
  assign job     = job_start_i ? job_next_i : job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q     <= '0;
      job_on_q  <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart;
      if (job_start_i) begin
        job_q    <= job_next_i;
        job_on_q <= 1'b1;
      end else if (abort_i) begin
        job_on_q <= 1'b0;
      end
    end
  end

  `MRJ_ASSUME(JobSegments,
              !job_start_i || (job_next_i.seg_count != '0 && 32'(job_next_i.seg_count) <= MaxSegs))
  `MRJ_ASSUME(JobFftSize, !job_start_i || job_next_i.fft_size != 2'd3)

  // Capture side: one pass at a time, a segment of any length from one sample
  env_state_e env_state_d, env_state_q;
  logic [SegIdxW-1:0] env_seg_d, env_seg_q;
  logic pass_ready;
  logic pass_fire;
  logic sample;
  logic seg_last;
  logic pass_last;
  logic acc_ready;
  logic dump_done;

  assign pass_fire = pass_valid_i && pass_ready && job_on_q && !restart &&
                     (env_state_q == ENV_IDLE);
  assign sample = sample_i && (env_state_q == ENV_RUN) && !restart;
  assign seg_last = sample && seg_last_i;
  assign pass_last = seg_last && (SegCountW'(env_seg_q) == job.seg_count - SegCountW'(1));

  always_comb begin
    env_state_d = env_state_q;
    env_seg_d   = env_seg_q;

    unique case (env_state_q)
      ENV_IDLE: begin
        if (pass_fire) begin
          env_state_d = ENV_WAIT;
          env_seg_d   = '0;
        end
      end
      ENV_WAIT: begin
        if (acc_ready) begin
          env_state_d = ENV_RUN;
        end
      end
      ENV_RUN: begin
        if (seg_last) begin
          env_state_d = ENV_HOLD;
        end
      end
      ENV_HOLD: begin
        if (dump_done) begin
          env_seg_d = env_seg_q + SegIdxW'(1);
          if (SegCountW'(env_seg_q) == job.seg_count - SegCountW'(1)) begin
            env_state_d = ENV_IDLE;
          end else begin
            env_state_d = ENV_RUN;
          end
        end
      end
      default: env_state_d = ENV_IDLE;
    endcase

    if (restart) begin
      env_state_d = ENV_IDLE;
      env_seg_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_state_q <= ENV_IDLE;
      env_seg_q   <= '0;
    end else begin
      env_state_q <= env_state_d;
      env_seg_q   <= env_seg_d;
    end
  end

  // Sample flags only, and one stale sample that may still arrive after a restart
  mix_t mix;

  always_comb begin
    mix = '0;
    if (sample) begin
      mix.valid     = 1'b1;
      mix.seg_last  = seg_last;
      mix.pass_last = pass_last;
    end else if (restart_q && stale_i) begin
      mix.valid     = 1'b1;
      mix.seg_last  = stale_last_i;
      mix.pass_last = stale_last_i;
    end
  end

  // Slot commands only for a running job
  logic rd_cmd_valid;

  assign rd_cmd_valid = rd_cmd_valid_i && (job_on_q || job_start_i);

  // Unit under proof
  logic    rd_cmd_ready;
  logic    fft_valid;
  fft_in_t fft_data;
  logic    idle;

  mrj_corr u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job),
      .job_start_i   (job_start_i),
      .abort_i       (abort_i),
      .pass_ready_o  (pass_ready),
      .pass_valid_i  (pass_fire),
      .pass_i        ('0),
      .acc_ready_o   (acc_ready),
      .mix_i         (mix),
      .replica_i     ('0),
      .dump_done_o   (dump_done),
      .rd_cmd_valid_i(rd_cmd_valid),
      .rd_cmd_ready_o(rd_cmd_ready),
      .rd_cmd_i      ('0),
      .fft_valid_o   (fft_valid),
      .fft_ready_i   (fft_ready_i),
      .fft_o         (fft_data),
      .sat_o         (),
      .idle_o        (idle)
  );

  // Reader ports as the reader's bound check sees them
  logic reader_clear;
  logic reader_start;
  logic reader_release;
  logic reader_fetch_busy;

  assign reader_clear      = u_corr.restart;
  assign reader_start      = u_corr.read_start;
  assign reader_release    = u_corr.read_release;
  assign reader_fetch_busy = u_corr.fetch_busy;

  // Starts not yet released, counted as the reader's check counts them
  logic [1:0] pending_q;
  logic       started;

  assign started = reader_start && !reader_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (reader_clear) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + 2'(started) - 2'(reader_release);
    end
  end

  // The reader's proof gives this rule while it assumes ReaderStartSlot. We can
  // take both because the release is a function of registers, fft_ready and the
  // clear, never of a start in the same cycle.
  `MRJ_ASSUME(ReleaseOnlyPending, !rst_ni || !reader_release || pending_q != '0)

  // The reader's start rules
  `MRJ_PROVE(ReaderStartFree, !rst_ni || !reader_start || !reader_fetch_busy)
  `MRJ_PROVE(ReaderStartSlot,
             !rst_ni || !reader_start || reader_clear || pending_q != 2'd2 || reader_release)

  // A start while the slot before it is still being read
  `MRJ_REACH(SecondSlotStart, rst_ni && started && pending_q == 2'd1)

  // Helper invariants on the slot counters
  logic [1:0] claimed;
  logic [1:0] full;
  logic [1:0] read;

  assign claimed = u_corr.claim_count_q - u_corr.release_count_q;
  assign full    = u_corr.full_count_q - u_corr.release_count_q;
  assign read    = u_corr.read_count_q - u_corr.release_count_q;

  `MRJ_PROVE(HelperPending, !rst_ni || pending_q == read)
  `MRJ_PROVE(HelperReadNotAhead, !rst_ni || read <= full)
  `MRJ_PROVE(HelperFullNotAhead, !rst_ni || full <= claimed)
  `MRJ_PROVE(HelperSlotLimit, !rst_ni || claimed <= u_corr.slot_limit)
  `MRJ_PROVE(HelperClaimOpen, !rst_ni || (claimed - full) == 2'(u_corr.claimed_q))

  // Helper invariants tying the dump and the pass flags to the capture side
  logic [1:0] dump_stages;
  logic       last_expected;

  assign dump_stages = 2'(u_corr.u_dump.dump_q) + 2'(u_corr.u_dump.stage_valid_q) +
                       2'(u_corr.u_dump.done_q);
  assign last_expected = SegCountW'(env_seg_q) == job_q.seg_count - SegCountW'(1);

  `MRJ_PROVE(HelperJobHeld, !rst_ni || 32'(job_q.seg_count) <= MaxSegs)
  `MRJ_PROVE(HelperJobSegments, !rst_ni || !job_on_q || job_q.seg_count != '0)
  `MRJ_PROVE(HelperPassInJob, !rst_ni || env_state_q == ENV_IDLE || job_on_q)
  `MRJ_PROVE(HelperPassFlag, !rst_ni || u_corr.pass_q == (env_state_q != ENV_IDLE))
  `MRJ_PROVE(HelperClaimedInSegment,
             !rst_ni || !(env_state_q inside {ENV_RUN, ENV_HOLD}) || u_corr.claimed_q)
  `MRJ_PROVE(HelperClaimedInPass, !rst_ni || !u_corr.claimed_q || u_corr.pass_q)
  `MRJ_PROVE(HelperDumpInHold, !rst_ni || dump_stages == '0 || env_state_q == ENV_HOLD)
  `MRJ_PROVE(HelperHoldDumps, !rst_ni || env_state_q != ENV_HOLD || dump_stages == 2'd1)

  // The formal build has one row, so every dump is a single shift and write
  `MRJ_PROVE(HelperDumpRow, !rst_ni || u_corr.u_dump.row_q == '0)
  `MRJ_PROVE(HelperDumpLast, !rst_ni || !u_corr.u_dump.stage_valid_q || u_corr.u_dump.stage_last_q)
  `MRJ_PROVE(HelperFlushIdle, !rst_ni || !u_corr.u_dump.flush_q || env_state_q == ENV_IDLE)
  `MRJ_PROVE(HelperLastSegment,
             !rst_ni || env_state_q != ENV_HOLD || u_corr.last_seg_q == last_expected)

  logic unused_outputs;

  assign unused_outputs = ^{rd_cmd_ready, fft_valid, fft_data, idle};

endmodule
