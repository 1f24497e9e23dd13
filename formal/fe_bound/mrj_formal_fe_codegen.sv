// Code generator harness: job starts, pass commands and code steps from free
// inputs within the sequencer's and the replay's rules. The proof task takes
// LFSR codes of any length, the cover task short codes of every source.

`include "mrj_formal.svh"

module mrj_formal_fe_codegen
  import mrj_pkg::*;
#(
    parameter int unsigned       MaxProofCode  = 40,
    parameter int unsigned       MaxProofPrime = 61,
    parameter logic        [2:0] Sources       = 3'b111
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_start_i,
    input logic                  abort_i,
    input job_desc_t             job_next_i,
    input logic                  pass_valid_i,
    input pass_cmd_t             pass_i,
    input logic      [StepW-1:0] step_i,
    input logic                  mem_req_valid_i,
    input mem_req_t              mem_req_i
);

  `MRJ_RESET_FIRST

  job_desc_t job_q;
  job_desc_t job;
  logic      job_on_q;

  assign job = job_start_i ? job_next_i : job_q;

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

  // Fields as the push checks leave them, in the proof's range
  `MRJ_ASSUME(JobSource,
              !job_start_i || (job_next_i.code_src != 2'd3 && Sources[job_next_i.code_src]))
  `MRJ_ASSUME(JobSubcarrier, !job_start_i || job_next_i.subcarrier != 2'd3)
  `MRJ_ASSUME(
      JobCodeLen,
      !job_start_i || (job_next_i.code_len != '0 && 32'(job_next_i.code_len) <= MaxProofCode))
  `MRJ_ASSUME(
      JobMemory,
      !job_start_i || job_next_i.code_src != CODE_MEMORY || 32'(job_next_i.code_len) <= MemCodeChips)
  `MRJ_ASSUME(
      JobWeil,
      !job_start_i || job_next_i.code_src != CODE_WEIL || (job_next_i.code_len >= ChipW'(4) && job_next_i.weil_prime[0] && job_next_i.weil_prime >= ChipW'(3) && 32'(job_next_i.weil_prime) <= MaxProofPrime))

  // Commands and steps only in a job, never beside a restart
  logic pass_ready;
  logic pass_fire;

  assign pass_fire = pass_valid_i && pass_ready && job_on_q && !job_start_i && !abort_i;

  `MRJ_ASSUME(StepInJob, job_on_q || step_i == '0)
  `MRJ_ASSUME(StartWithoutAbort, !job_start_i || !abort_i)

  logic                   line_ready;
  logic [NumBranches-1:0] replica;
  logic                   mem_req_ready;
  logic                   mem_rsp_valid;
  logic [           31:0] mem_rsp_rdata;
  logic [      ChipW-1:0] table_prime;
  logic                   table_valid;
  logic                   table_building;
  logic                   idle;

  mrj_codegen u_codegen (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job),
      .job_start_i     (job_start_i),
      .abort_i         (abort_i),
      .pass_ready_o    (pass_ready),
      .pass_valid_i    (pass_fire),
      .pass_i          (pass_i),
      .line_ready_o    (line_ready),
      .step_i          (step_i),
      .replica_o       (replica),
      .mem_req_valid_i (mem_req_valid_i),
      .mem_req_ready_o (mem_req_ready),
      .mem_req_i       (mem_req_i),
      .mem_rsp_valid_o (mem_rsp_valid),
      .mem_rsp_rdata_o (mem_rsp_rdata),
      .table_prime_o   (table_prime),
      .table_valid_o   (table_valid),
      .table_building_o(table_building),
      .idle_o          (idle)
  );

  // A job starts after the previous one has ended, so with the generator idle
  `MRJ_ASSUME(StartWhenIdle, !job_start_i || idle)

  mrj_fe_codegen_checks u_checks (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job),
      .job_start_i     (job_start_i),
      .abort_i         (abort_i),
      .pass_valid_i    (pass_fire),
      .pass_i          (pass_i),
      .pass_ready_i    (pass_ready),
      .line_ready_i    (line_ready),
      .step_i          (step_i),
      .table_building_i(table_building)
  );

  // Induction helpers for the LFSR proof. The reader does not see the unit's
  // enum constants, so we compare the encoding.
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateSetup = 3'd1;
  localparam logic [2:0] StateSeek = 3'd2;
  localparam logic [2:0] StateRestore = 3'd3;
  localparam logic [2:0] StateFill = 3'd4;
  localparam int unsigned SetupEnd = 16;

  logic [2:0] state;
  logic [15:0] fill_limit;
  logic [15:0] prep_age;
  logic [15:0] prep_limit;
  logic [15:0] start_age;
  logic [15:0] target;
  logic [15:0] index;
  logic mod_busy;
  logic preparing;

  assign state      = u_codegen.state_q;
  assign fill_limit = u_checks.fill_limit;
  assign prep_age   = u_checks.prep_age_q;
  assign prep_limit = u_checks.prep_limit_q;
  assign start_age  = u_checks.start_age_q;
  assign target     = 16'(u_codegen.target_q);
  assign index      = 16'(u_codegen.index_q);
  assign mod_busy   = u_codegen.pos_mod_busy;
  assign preparing  = state == StateSeek || state == StateRestore || state == StateFill;

  `MRJ_PROVE(
      HelperSetup,
      !rst_ni || state != StateSetup || (u_checks.start_wait_q && !u_checks.prep_q && !line_ready && !u_checks.seek_seen_q && !u_codegen.run_q && u_codegen.index_mod_busy == mod_busy && u_codegen.u_index_mod.bits_left_q == u_codegen.u_pos_mod.bits_left_q && ((mod_busy && !u_codegen.setup_step_q && 32'(start_age) + 32'(u_codegen.u_pos_mod.bits_left_q) == SetupEnd) || (!mod_busy && !u_codegen.setup_step_q && 32'(start_age) == SetupEnd) || (!mod_busy && u_codegen.setup_step_q && 32'(start_age) == SetupEnd + 1))))
  `MRJ_PROVE(HelperModIdle,
             !rst_ni || state == StateSetup || (!mod_busy && !u_codegen.index_mod_busy))
  `MRJ_PROVE(
      HelperPreparing,
      !rst_ni || !preparing || (u_checks.prep_q && !u_checks.start_wait_q && !line_ready && job_on_q))
  `MRJ_PROVE(HelperTarget, !rst_ni || !preparing || target < 16'(job.code_len))
  `MRJ_PROVE(
      HelperSeek,
      !rst_ni || state != StateSeek || (prep_age == index + 16'd1 && index <= target && !u_codegen.run_q && prep_limit == fill_limit + target + 16'd1))
  `MRJ_PROVE(
      HelperRestore,
      !rst_ni || state != StateRestore || (prep_age == target + 16'd2 && prep_limit == fill_limit + target + 16'd1) || (prep_age == 16'd1 && prep_limit == fill_limit))
  `MRJ_PROVE(
      HelperFill,
      !rst_ni || state != StateFill || (u_codegen.run_q && 32'(u_codegen.fill_left_q) <= LineStages && ((prep_limit == fill_limit + target + 16'd1 && prep_age >= target + 16'd3) || (prep_limit == fill_limit && prep_age >= 16'd2))))
  `MRJ_PROVE(HelperIdle, !rst_ni || state != StateIdle || !u_checks.prep_q || line_ready)
  `MRJ_PROVE(HelperLineIdle, !rst_ni || !line_ready || (state == StateIdle && u_codegen.run_q))
  `MRJ_PROVE(
      HelperBuilding,
      !rst_ni || !table_building || ((state == StateSetup || state == StateIdle) && !u_checks.prep_q && u_checks.start_wait_q && !line_ready && !u_checks.seek_seen_q))
  `MRJ_PROVE(
      HelperJob,
      !rst_ni || !job_on_q || (job_q.code_src != 2'd3 && Sources[job_q.code_src] && job_q.subcarrier != 2'd3 && job_q.code_len != '0 && 32'(job_q.code_len) <= MaxProofCode && (job_q.code_src != CODE_MEMORY || 32'(job_q.code_len) <= MemCodeChips) && (job_q.code_src != CODE_WEIL || (job_q.code_len >= ChipW'(4) && job_q.weil_prime[0] && job_q.weil_prime >= ChipW'(3) && 32'(job_q.weil_prime) <= MaxProofPrime))))

  `MRJ_PROVE(
      HelperRun,
      !rst_ni || !u_codegen.run_q || state == StateFill || (state == StateIdle && line_ready))
  `MRJ_PROVE(HelperSeekSeen, !rst_ni || !preparing || u_checks.seek_seen_q)
  `MRJ_PROVE(HelperStartWait,
             !rst_ni || !u_checks.start_wait_q || (job_on_q && !u_checks.seek_seen_q))

  // Prefill after a seek, of an LFSR and of a memory code
  `MRJ_REACH(ReachSeekLine,
             rst_ni && line_ready && u_checks.prep_q && u_checks.prep_limit_q > 16'd12)
  `MRJ_REACH(ReachMemoryLine,
             rst_ni && line_ready && u_checks.prep_q && job.code_src == CODE_MEMORY)

  logic unused_outputs;

  assign unused_outputs = ^{replica, mem_req_ready, mem_rsp_valid, mem_rsp_rdata, table_prime,
                            table_valid, idle};

endmodule
