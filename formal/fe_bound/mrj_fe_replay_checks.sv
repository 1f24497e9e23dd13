// Replay as corr and the code generator expect it: mixed samples only while
// corr holds a claimed slot and no dump runs, code steps only on a ready line

`include "mrj_formal.svh"

module mrj_fe_replay_checks
  import mrj_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_start_i,
    input logic                  abort_i,
    input logic                  pass_valid_i,
    input pass_cmd_t             pass_i,
    input logic                  line_ready_i,
    input logic                  acc_ready_i,
    input logic                  dump_done_i,
    input mix_t                  mix_i,
    input logic      [StepW-1:0] step_i
);

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_WAIT,
    SLOT_OPEN,
    SLOT_DUMP
  } slot_state_e;

  logic restart;
  logic restart_q;
  logic first_fire_q;
  logic line_ready_q;

  assign restart = job_start_i || abort_i;

  // The pass as corr sees it
  slot_state_e state_d, state_q;
  logic last_d, last_q;

  always_comb begin
    state_d = state_q;
    last_d  = last_q;
    unique case (state_q)
      SLOT_IDLE: begin
        if (pass_valid_i) begin
          state_d = SLOT_WAIT;
        end
      end
      SLOT_WAIT: begin
        if (acc_ready_i) begin
          state_d = SLOT_OPEN;
        end
      end
      SLOT_OPEN: begin
        if (mix_i.valid && mix_i.seg_last) begin
          state_d = SLOT_DUMP;
          last_d  = mix_i.pass_last;
        end
      end
      default: begin
        if (dump_done_i) begin
          state_d = last_q ? SLOT_IDLE : SLOT_OPEN;
        end
      end
    endcase
    if (restart) begin
      state_d = SLOT_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SLOT_IDLE;
      last_q       <= 1'b0;
      restart_q    <= 1'b0;
      first_fire_q <= 1'b0;
      line_ready_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      last_q       <= last_d;
      restart_q    <= restart;
      first_fire_q <= pass_valid_i && pass_i.first_window;
      line_ready_q <= line_ready_i;
    end
  end

  // The code generator drops the line at a first window and keeps it otherwise
  `MRJ_ASSUME(ReplayLineDropsAtFirst, !rst_ni || !first_fire_q || !line_ready_i)
  `MRJ_ASSUME(ReplayLineHeld, !rst_ni || !line_ready_q || line_ready_i || first_fire_q || restart_q)

  // Corr reports a dump only after the segment's last sample
  `MRJ_ASSUME(ReplayDumpInDump, !rst_ni || !dump_done_i || state_q == SLOT_DUMP)

  // A stale sample may follow a restart, as corr allows
  `MRJ_PROVE(ReplayMixWhenOpen, !rst_ni || !mix_i.valid || state_q == SLOT_OPEN || restart_q)
  `MRJ_PROVE(ReplayStepOnReadyLine, !rst_ni || step_i == '0 || line_ready_i)

endmodule
