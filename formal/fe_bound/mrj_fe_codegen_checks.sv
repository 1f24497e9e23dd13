// Code generator timing: setup after a job start, seek and prefill after a first
// window, and the line and ready levels the replay relies on

`include "mrj_formal.svh"

module mrj_fe_codegen_checks
  import mrj_pkg::*;
#(
    parameter int unsigned SetupLimit     = 18,
    parameter int unsigned LfsrFillExtra  = 3,
    parameter int unsigned TableFillExtra = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input job_desc_t             job_i,
    input logic                  job_start_i,
    input logic                  abort_i,
    input logic                  pass_valid_i,
    input pass_cmd_t             pass_i,
    input logic                  pass_ready_i,
    input logic                  line_ready_i,
    input logic      [StepW-1:0] step_i,
    input logic                  table_building_i
);

  // The table streams may deliver only half a chip a clock, the LFSRs a chip
  localparam int unsigned LfsrFill = (2 * NumBranches + 2) / 3 + LfsrFillExtra;
  localparam int unsigned TableFill = NumBranches + TableFillExtra;
  localparam int unsigned AgeW = 16;

  logic restart;
  logic first_fire;
  logic [AgeW-1:0] fill_limit;
  logic [AgeW-1:0] prep_limit;

  assign restart = job_start_i || abort_i;
  assign first_fire = pass_valid_i && pass_i.first_window && !restart;
  assign fill_limit = (job_i.code_src == CODE_LFSR) ? AgeW'(LfsrFill) : AgeW'(TableFill);
  assign prep_limit = fill_limit +
      (pass_i.seek ? AgeW'(pass_i.group_phase[PhaseW-1:1]) + AgeW'(1) : '0);

  // Cycles since the job start and since a first window, both saturating
  logic start_wait_q;
  logic [AgeW-1:0] start_age_q;
  logic prep_q;
  logic [AgeW-1:0] prep_age_q;
  logic [AgeW-1:0] prep_limit_q;
  logic seek_seen_q;
  logic restart_q;
  logic first_fire_q;
  logic pass_fire_q;
  logic job_start_q;
  logic line_ready_q;
  logic pass_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 1'b0;
      start_age_q  <= '0;
      prep_q       <= 1'b0;
      prep_age_q   <= '0;
      prep_limit_q <= '0;
      seek_seen_q  <= 1'b0;
      restart_q    <= 1'b0;
      first_fire_q <= 1'b0;
      pass_fire_q  <= 1'b0;
      job_start_q  <= 1'b0;
      line_ready_q <= 1'b0;
      pass_ready_q <= 1'b0;
    end else begin
      restart_q    <= restart;
      first_fire_q <= first_fire;
      pass_fire_q  <= pass_valid_i;
      job_start_q  <= job_start_i;
      line_ready_q <= line_ready_i;
      pass_ready_q <= pass_ready_i;

      if (job_start_i) begin
        start_wait_q <= 1'b1;
        start_age_q  <= AgeW'(1);
      end else if (abort_i || pass_valid_i) begin
        start_wait_q <= 1'b0;
      end else if (start_age_q != '1) begin
        start_age_q <= start_age_q + AgeW'(1);
      end

      if (restart) begin
        prep_q <= 1'b0;
      end else if (first_fire) begin
        prep_q       <= 1'b1;
        prep_age_q   <= AgeW'(1);
        prep_limit_q <= prep_limit;
      end else if (line_ready_i) begin
        prep_q <= 1'b0;
      end else if (prep_age_q != '1) begin
        prep_age_q <= prep_age_q + AgeW'(1);
      end

      if (restart) begin
        seek_seen_q <= 1'b0;
      end else if (pass_valid_i && pass_i.seek) begin
        seek_seen_q <= 1'b1;
      end
    end
  end

  // Sequencer and replay
  `MRJ_ASSUME(CgPassOnlyWhenReady, !rst_ni || !pass_valid_i || pass_ready_i)
  `MRJ_ASSUME(CgSeekIsFirst, !rst_ni || !pass_valid_i || !pass_i.seek || pass_i.first_window)
  `MRJ_ASSUME(CgRestoreAfterSeek,
              !rst_ni || !pass_valid_i || !pass_i.first_window || pass_i.seek || seek_seen_q)
  `MRJ_ASSUME(
      CgPhaseInCode,
      !rst_ni || !pass_valid_i || !pass_i.first_window || pass_i.group_phase[PhaseW-1:1] < job_i.code_len)
  `MRJ_ASSUME(CgStepOnReadyLine, !rst_ni || step_i == '0 || line_ready_i)

  // Ready after the setup, or once a table build is over
  `MRJ_PROVE(
      CgSetupBound,
      !rst_ni || !start_wait_q || 32'(start_age_q) < SetupLimit || table_building_i || pass_ready_i)

  // Seek to chip hb div 2, restore and prefill, then line and command ready
  `MRJ_PROVE(CgPrepBound, !rst_ni || !prep_q || line_ready_i || prep_age_q <= prep_limit_q)
  `MRJ_PROVE(CgLineMeansReady, !rst_ni || !line_ready_i || pass_ready_i)

  // The line drops at a first window and is held otherwise
  `MRJ_PROVE(CgLineDropsAtFirst, !rst_ni || !first_fire_q || !line_ready_i)
  `MRJ_PROVE(CgLineHeld, !rst_ni || !line_ready_q || line_ready_i || first_fire_q || restart_q)

  // Ready is held until a command or a job start takes it
  `MRJ_PROVE(CgReadyHeld, !rst_ni || !pass_ready_q || pass_ready_i || pass_fire_q || job_start_q)

endmodule
