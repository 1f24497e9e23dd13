// Correlator harness: every (branch, segment) entry of a pass reaches the
// coherent banks exactly once. The harness plays capture and ctrl around
// mrj_corr and lets a segment end after any number of samples from MinSamples
// on, so one proof covers every segment length M of at least MinSamples. It
// also checks the flush after an abort.

`include "mrj_formal.svh"

module mrj_formal_corr
  import mrj_pkg::*;
#(
    parameter int unsigned MinSamples = 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          job_start_i,
    input logic                          abort_i,
    input job_desc_t                     job_next_i,
    input logic                          pass_valid_i,
    input logic                          sample_i,
    input logic                          seg_last_i,
    input logic                          stale_i,
    input logic                          stale_last_i,
    input logic signed [       MixW-1:0] mix_re_i,
    input logic signed [       MixW-1:0] mix_im_i,
    input logic        [NumBranches-1:0] replica_i,
    input logic                          rd_cmd_valid_i,
    input logic                          fft_ready_i
);

  localparam int unsigned SegIdxW = $clog2(MaxSegs);
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned CountW = $clog2(MinSamples + 1);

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

  // Capture side: one pass at a time, segments ended by seg_last
  env_state_e env_state_d, env_state_q;
  logic [SegIdxW-1:0] env_seg_d, env_seg_q;
  logic [CountW-1:0] env_count_d, env_count_q;
  logic env_slot_d, env_slot_q;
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
  assign seg_last = sample && seg_last_i && (32'(env_count_q) + 1 >= MinSamples);
  assign pass_last = seg_last && (SegCountW'(env_seg_q) == job.seg_count - SegCountW'(1));

  always_comb begin
    env_state_d = env_state_q;
    env_seg_d   = env_seg_q;
    env_count_d = env_count_q;
    env_slot_d  = env_slot_q;

    unique case (env_state_q)
      ENV_IDLE: begin
        if (pass_fire) begin
          env_state_d = ENV_WAIT;
          env_seg_d   = '0;
          env_count_d = '0;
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
          env_count_d = '0;
        end else if (sample && 32'(env_count_q) < MinSamples) begin
          env_count_d = env_count_q + CountW'(1);
        end
      end
      ENV_HOLD: begin
        if (dump_done) begin
          env_seg_d = env_seg_q + SegIdxW'(1);
          if (SegCountW'(env_seg_q) == job.seg_count - SegCountW'(1)) begin
            env_state_d = ENV_IDLE;
            env_slot_d  = !env_slot_q;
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
      env_count_d = '0;
      env_slot_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_state_q <= ENV_IDLE;
      env_seg_q   <= '0;
      env_count_q <= '0;
      env_slot_q  <= 1'b0;
    end else begin
      env_state_q <= env_state_d;
      env_seg_q   <= env_seg_d;
      env_count_q <= env_count_d;
      env_slot_q  <= env_slot_d;
    end
  end

  // Mixed samples, and one stale sample that may still arrive after a restart
  mix_t mix;

  always_comb begin
    mix = '0;
    if (sample) begin
      mix = '{valid: 1'b1, i: mix_re_i, q: mix_im_i, seg_last: seg_last, pass_last: pass_last};
    end else if (restart_q && stale_i) begin
      mix = '{
          valid: 1'b1,
          i: mix_re_i,
          q: mix_im_i,
          seg_last: stale_last_i,
          pass_last: stale_last_i
      };
    end
  end

  // Slot commands only for a running job
  logic rd_cmd_valid;

  assign rd_cmd_valid = rd_cmd_valid_i && (job_on_q || job_start_i);

  // Unit under proof
  logic      rd_cmd_ready;
  logic      fft_valid;
  fft_in_t   fft_data;
  logic      idle;
  pass_cmd_t pass_cmd;

  assign pass_cmd = '0;

  mrj_corr u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job),
      .job_start_i   (job_start_i),
      .abort_i       (abort_i),
      .pass_ready_o  (pass_ready),
      .pass_valid_i  (pass_fire),
      .pass_i        (pass_cmd),
      .acc_ready_o   (acc_ready),
      .mix_i         (mix),
      .replica_i     (replica_i),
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

  // Pass timing
  mrj_fe_corr_checks u_timing (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (job),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .pass_valid_i(pass_fire),
      .pass_ready_i(pass_ready),
      .acc_ready_i (acc_ready),
      .mix_i       (mix),
      .dump_done_i (dump_done),
      .slot_free_i (u_corr.occupancy < u_corr.slot_limit)
  );

  // Bank writes decoded with the layout of the specification
  logic                               wr_en;
  logic [NumBanks-1:0][BankAddrW-1:0] wr_addr;
  logic [NumBanks-1:0][  BranchW-1:0] wr_branch;
  logic [NumBanks-1:0][SegCountW-1:0] wr_seg;
  logic [NumBanks-1:0]                wr_slot;
  logic [NumBanks-1:0]                wr_placed;
  logic [NumBanks-1:0]                wr_again;
  logic [NumBanks-1:0]                wr_clash;

  assign wr_en   = u_corr.u_banks.wr_en_i;
  assign wr_addr = u_corr.u_banks.wr_addr_i;

  // Entries seen in the current pass
  logic [NumBranches-1:0][MaxSegs-1:0] written_d, written_q;
  logic [NumBranches-1:0] seg_complete;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [LaneW-1:0] lane;

    assign wr_branch[bank] = wr_addr[bank][BankAddrW-1-:BranchW];
    assign wr_slot[bank] = wr_addr[bank][2];
    assign lane = LaneW'(bank) - LaneW'(wr_branch[bank]);
    assign wr_seg[bank] = SegCountW'({wr_addr[bank][1:0], lane});

    assign wr_placed[bank] = (wr_seg[bank] == SegCountW'(env_seg_q)) &&
                             (wr_slot[bank] == env_slot_q);
    assign wr_again[bank] = written_q[wr_branch[bank]][env_seg_q];

    // Two banks of one cycle never take the same branch
    always_comb begin
      wr_clash[bank] = 1'b0;
      for (int other = 0; other < bank; other++) begin
        if (wr_branch[other] == wr_branch[bank]) begin
          wr_clash[bank] = 1'b1;
        end
      end
    end
  end

  for (genvar branch = 0; branch < NumBranches; branch++) begin : g_branch
    assign seg_complete[branch] = written_q[branch][env_seg_q];
  end

  always_comb begin
    written_d = written_q;
    if (wr_en) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        written_d[wr_branch[bank]][env_seg_q] = 1'b1;
      end
    end
    if (pass_fire || restart) begin
      written_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      written_q <= written_d;
    end
  end

  // Phase flags, also read by the simulation
  logic env_idle;
  logic env_hold;
  logic pass_end;

  assign env_idle = env_state_q == ENV_IDLE;
  assign env_hold = env_state_q == ENV_HOLD;
  assign pass_end = dump_done && env_hold && !restart &&
                    SegCountW'(env_seg_q) == job.seg_count - SegCountW'(1);

  // Writes only while the pass waits for its dump, into the entry of the
  // segment just ended and the pass's own slot, never twice
  `MRJ_PROVE(WriteInDump, !rst_ni || !wr_en || env_hold)
  `MRJ_PROVE(WritePlaced, !rst_ni || !wr_en || wr_placed == '1)
  `MRJ_PROVE(WriteOnce, !rst_ni || !wr_en || (wr_again | wr_clash) == '0)

  // The dump of a segment is reported only once all its entries are written
  `MRJ_PROVE(DoneInDump, !rst_ni || !dump_done || env_hold)
  `MRJ_PROVE(DoneComplete, !rst_ni || !dump_done || seg_complete == '1)

  // After an abort, with no job started since, idle within 64 cycles
  localparam int unsigned IdleLimit = 64;

  logic       flushing_q;
  logic [6:0] flush_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushing_q  <= 1'b0;
      flush_age_q <= '0;
    end else if (job_start_i) begin
      flushing_q <= 1'b0;
    end else if (abort_i) begin
      flushing_q  <= 1'b1;
      flush_age_q <= '0;
    end else if (flushing_q && flush_age_q != '1) begin
      flush_age_q <= flush_age_q + 7'd1;
    end
  end

  `MRJ_PROVE(IdleAfterAbort, !rst_ni || !flushing_q || 32'(flush_age_q) + 1 < IdleLimit || idle)

  // No frame point to the FFT after an abort
  `MRJ_PROVE(QuietAfterAbort, !rst_ni || !flushing_q || !fft_valid)

  // A pass of four segments completes, and a pass in the second slot
  `MRJ_REACH(FourSegmentPass, rst_ni && dump_done && job.seg_count == 7'd4 && env_seg_q == 2'd3)
  `MRJ_REACH(SecondSlotPass,
             rst_ni && dump_done && env_slot_q && SegCountW'(env_seg_q) == job.seg_count - 7'd1)

  logic unused_outputs;

  assign unused_outputs = ^{rd_cmd_ready, fft_valid, fft_data, idle};

endmodule
