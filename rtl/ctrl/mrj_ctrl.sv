// Control unit: APB registers, job queue, job sequencer and result FIFO
//
// Firmware stages a job in registers and pushes it into the queue. The
// sequencer runs one job at a time, issues its pass, slot and block commands
// and writes one result per job into the four-entry result FIFO, which the
// RES registers show.

`include "mrj_assert.svh"

module mrj_ctrl
  import mrj_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic        [ApbAddrW-1:0] paddr_i,
    input  logic        [ApbDataW-1:0] pwdata_i,
    input  logic        [         3:0] pstrb_i,
    input  logic        [         2:0] pprot_i,
    output logic                       pready_o,
    output logic        [ApbDataW-1:0] prdata_o,
    output logic                       pslverr_o,
    output logic                       irq_o,
    output job_desc_t                  job_o,
    output logic                       job_start_o,
    output logic                       abort_o,
    output logic                       cap_start_o,
    output logic        [ CapLenW-1:0] cap_len_o,
    input  cap_status_t                cap_status_i,
    output logic                       pass_valid_o,
    input  logic                       pass_ready_i,
    output pass_cmd_t                  pass_o,
    output logic                       rd_cmd_valid_o,
    input  logic                       rd_cmd_ready_i,
    output slot_cmd_t                  rd_cmd_o,
    output logic                       blk_valid_o,
    input  logic                       blk_ready_i,
    output blk_cmd_t                   blk_o,
    input  logic                       res_valid_i,
    output logic                       res_ready_o,
    input  nc_result_t                 res_i,
    output logic                       mem_req_valid_o,
    input  logic                       mem_req_ready_i,
    output mem_req_t                   mem_req_o,
    input  logic                       mem_rsp_valid_i,
    input  logic        [        31:0] mem_rsp_rdata_i,
    input  logic        [   ChipW-1:0] table_prime_i,
    input  logic                       table_valid_i,
    input  logic                       table_building_i,
    input  logic                       units_idle_i
);

  localparam int unsigned WindowLenW = 19;
  localparam int unsigned WindowEndW = 28;
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);

  job_desc_t stage;
  logic push_start;
  logic push_done;
  err_e push_err;
  logic flush;
  logic [3:0] flushed;
  logic abort_cmd;
  logic pop;
  logic hold_start;
  logic [3:0] queue_count;
  logic load;
  logic load_ready;
  logic load_busy;
  logic load_done;
  code_src_e head_src;
  logic queue_mem_used;
  logic [WindowLenW-1:0] window_len;
  logic [WindowEndW-1:0] window_end;
  logic job_running;
  logic mem_running;
  logic weil_running;
  logic result_write;
  result_t result_in;
  result_t result_head;
  logic result_room;
  logic result_present;
  logic [ResultCountW-1:0] result_count;
  logic [2:0] pprot_unused;

  assign pprot_unused = pprot_i;

  // Registers
  mrj_ctrl_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .stage_o         (stage),
      .push_start_o    (push_start),
      .push_done_i     (push_done),
      .push_err_i      (push_err),
      .flush_o         (flush),
      .flushed_i       (flushed),
      .abort_o         (abort_cmd),
      .pop_o           (pop),
      .cap_start_o     (cap_start_o),
      .cap_len_o       (cap_len_o),
      .hold_start_o    (hold_start),
      .queue_count_i   (queue_count),
      .result_count_i  (3'(result_count)),
      .job_running_i   (job_running),
      .mem_used_i      (queue_mem_used || mem_running),
      .weil_running_i  (weil_running),
      .result_write_i  (result_write),
      .result_i        (result_head),
      .cap_status_i    (cap_status_i),
      .table_prime_i   (table_prime_i),
      .table_valid_i   (table_valid_i),
      .table_building_i(table_building_i),
      .mem_req_valid_o (mem_req_valid_o),
      .mem_req_ready_i (mem_req_ready_i),
      .mem_req_o       (mem_req_o),
      .mem_rsp_valid_i (mem_rsp_valid_i),
      .mem_rsp_rdata_i (mem_rsp_rdata_i)
  );

  // Job queue
  mrj_ctrl_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stage_i     (stage),
      .push_start_i(push_start),
      .push_done_o (push_done),
      .push_err_o  (push_err),
      .flush_i     (flush),
      .flushed_o   (flushed),
      .load_i      (load),
      .load_ready_o(load_ready),
      .load_done_o (load_done),
      .load_busy_o (load_busy),
      .head_src_o  (head_src),
      .mem_used_o  (queue_mem_used),
      .count_o     (queue_count),
      .job_o       (job_o),
      .window_len_o(window_len),
      .window_end_o(window_end)
  );

  // Sequencer
  mrj_ctrl_seq #(
      .WindowLenW(WindowLenW),
      .WindowEndW(WindowEndW)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job_o),
      .window_len_i  (window_len),
      .window_end_i  (window_end),
      .queue_count_i (queue_count),
      .load_ready_i  (load_ready),
      .load_busy_i   (load_busy),
      .load_done_i   (load_done),
      .head_src_i    (head_src),
      .load_o        (load),
      .hold_start_i  (hold_start),
      .abort_cmd_i   (abort_cmd),
      .cap_status_i  (cap_status_i),
      .result_full_i (!result_room),
      .result_write_o(result_write),
      .result_o      (result_in),
      .job_start_o   (job_start_o),
      .abort_o       (abort_o),
      .job_running_o (job_running),
      .mem_running_o (mem_running),
      .weil_running_o(weil_running),
      .pass_valid_o  (pass_valid_o),
      .pass_ready_i  (pass_ready_i),
      .pass_o        (pass_o),
      .rd_cmd_valid_o(rd_cmd_valid_o),
      .rd_cmd_ready_i(rd_cmd_ready_i),
      .rd_cmd_o      (rd_cmd_o),
      .blk_valid_o   (blk_valid_o),
      .blk_ready_i   (blk_ready_i),
      .blk_o         (blk_o),
      .res_valid_i   (res_valid_i),
      .res_ready_o   (res_ready_o),
      .res_i         (res_i),
      .units_idle_i  (units_idle_i)
  );

  // Result FIFO
  mrj_ctrl_fifo #(
      .Width($bits(result_t)),
      .Depth(ResultDepth)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (result_write),
      .in_ready_o (result_room),
      .in_i       (result_in),
      .out_valid_o(result_present),
      .out_ready_i(pop),
      .out_o      (result_head),
      .count_o    (result_count)
  );

  `MRJ_ASSERT(PopOnlyWhenPresent, pop |-> result_present)
  `MRJ_ASSERT(NoStartWhileRunning, load |-> !job_running)

  // Rules of the job bound proofs
  `MRJ_ASSERT(LoadEnds, load |=> ##[0:15] !load_busy)
  `MRJ_ASSERT(LoadDoneInTime, load |=> ##[0:15] load_done)
  `MRJ_ASSERT(NoCaptureInJob, job_running |-> !cap_status_i.busy)
  `MRJ_ASSERT(ResultRoom, job_running |-> result_room)
  `MRJ_ASSERT(CaptureStartNoAbort, cap_start_o |-> !abort_o && !cap_status_i.busy)
  `MRJ_ASSERT(JobStartNoAbort, job_start_o |-> !abort_o)
  `MRJ_ASSERT(JobStable, job_running && !load_busy |=> !job_running || $stable(job_o))
  `MRJ_ASSERT_KNOWN(PreadyKnown, pready_o)
  `MRJ_ASSERT_KNOWN(IrqKnown, irq_o)
  `MRJ_ASSERT_KNOWN(CapStartKnown, cap_start_o)
  `MRJ_ASSERT(CapStartNotWithJob, cap_start_o |-> !job_running)

endmodule
