// Code generator flush: idle within 64 cycles of an abort, with passes and code
// steps only during a job

`include "mrj_formal.svh"
`include "mrj_formal_flush.svh"

module mrj_formal_codegen_idle
  import mrj_pkg::*;
(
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

  logic                   pass_ready;
  logic                   pass_fire;
  logic                   line_ready;
  logic [NumBranches-1:0] replica;
  logic                   mem_req_ready;
  logic                   mem_rsp_valid;
  logic [           31:0] mem_rsp_rdata;
  logic [      ChipW-1:0] table_prime;
  logic                   table_valid;
  logic                   table_building;
  logic                   idle;

  assign pass_fire = pass_valid_i && pass_ready;

  `MRJ_FLUSH_CHECK(idle)

  `MRJ_ASSUME(QuietOutsideJob, job_on_q || (!pass_valid_i && step_i == '0))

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

  logic unused_outputs;

  assign unused_outputs = ^{line_ready, replica, mem_req_ready, mem_rsp_valid, mem_rsp_rdata,
                            table_prime, table_valid, table_building};

endmodule
