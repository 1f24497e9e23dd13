// Correlator pass timing: claim once a slot is free, dump within a fixed
// latency, and ready for the next pass after the last dump

`include "mrj_formal.svh"

module mrj_fe_corr_checks
  import mrj_pkg::*;
#(
    parameter int unsigned ClaimExtra = 1,
    parameter int unsigned DumpExtra  = 3
) (
    input logic      clk_i,
    input logic      rst_ni,
    input job_desc_t job_i,
    input logic      job_start_i,
    input logic      abort_i,
    input logic      pass_valid_i,
    input logic      pass_ready_i,
    input logic      acc_ready_i,
    input mix_t      mix_i,
    input logic      dump_done_i,
    input logic      slot_free_i
);

  // A claim right after a job start waits for the flush of NumRows shifts
  localparam int unsigned ClaimLimit = NumRows + ClaimExtra;
  localparam int unsigned DumpLimit = 2 * NumRows + DumpExtra;
  localparam int unsigned AgeW = 8;

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_WAIT,
    SLOT_OPEN,
    SLOT_DUMP
  } slot_state_e;

  logic restart;
  logic restart_q;

  assign restart = job_start_i || abort_i;

  slot_state_e state_d, state_q;
  logic last_d, last_q;
  logic [AgeW-1:0] free_age_d, free_age_q;
  logic [AgeW-1:0] dump_age_d, dump_age_q;

  always_comb begin
    state_d    = state_q;
    last_d     = last_q;
    free_age_d = '0;
    dump_age_d = '0;
    unique case (state_q)
      SLOT_IDLE: begin
        if (pass_valid_i) begin
          state_d = SLOT_WAIT;
        end
      end
      SLOT_WAIT: begin
        if (acc_ready_i) begin
          state_d = SLOT_OPEN;
        end else if (slot_free_i || free_age_q != '0) begin
          free_age_d = (free_age_q == '1) ? free_age_q : free_age_q + AgeW'(1);
        end
      end
      SLOT_OPEN: begin
        if (mix_i.valid && mix_i.seg_last) begin
          state_d    = SLOT_DUMP;
          last_d     = mix_i.pass_last;
          dump_age_d = AgeW'(1);
        end
      end
      default: begin
        if (dump_done_i) begin
          state_d = last_q ? SLOT_IDLE : SLOT_OPEN;
        end else begin
          dump_age_d = (dump_age_q == '1) ? dump_age_q : dump_age_q + AgeW'(1);
        end
      end
    endcase
    if (restart) begin
      state_d = SLOT_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= SLOT_IDLE;
      last_q     <= 1'b0;
      free_age_q <= '0;
      dump_age_q <= '0;
      restart_q  <= 1'b0;
    end else begin
      state_q    <= state_d;
      last_q     <= last_d;
      free_age_q <= free_age_d;
      dump_age_q <= dump_age_d;
      restart_q  <= restart;
    end
  end

  // Replay and sequencer
  `MRJ_ASSUME(CorrPassOnlyWhenReady, !rst_ni || !pass_valid_i || pass_ready_i)
  `MRJ_ASSUME(CorrMixWhenOpen, !rst_ni || !mix_i.valid || state_q == SLOT_OPEN || restart_q)

  // A free slot is claimed at once, and held while the replay may send samples
  `MRJ_PROVE(CorrClaimBound, !rst_ni || state_q != SLOT_WAIT || 32'(free_age_q) < ClaimLimit)
  `MRJ_PROVE(CorrAccHeld, !rst_ni || state_q != SLOT_OPEN || acc_ready_i)

  // Every segment is dumped within the latency, and reported only then
  `MRJ_PROVE(CorrDumpBound, !rst_ni || state_q != SLOT_DUMP || 32'(dump_age_q) <= DumpLimit)
  `MRJ_PROVE(CorrDoneInDump, !rst_ni || !dump_done_i || state_q == SLOT_DUMP)

  // Ready exactly between passes, so from the cycle after the last dump
  `MRJ_PROVE(CorrReadyBetweenPasses, !rst_ni || (pass_ready_i == (state_q == SLOT_IDLE)))

  logic unused_job;

  assign unused_job = ^job_i;

endmodule
