// Abort bound of the job sequencer: an accepted abort writes the job's result
// within AbortBound cycles, for any job state and any input, given the rest of
// the engine keeps its own rules. Every unit is idle at most IdleLimit cycles
// after abort_o, a job load stays busy at most LoadLimit cycles, and neither a
// capture nor a full result FIFO meets a running job.

`include "mrj_formal.svh"

module mrj_formal_abort
  import mrj_pkg::*;
#(
    parameter  int unsigned AbortBound = 256,
    parameter  int unsigned IdleLimit  = 64,
    parameter  int unsigned LoadLimit  = 16,
    localparam int unsigned WindowLenW = 19,
    localparam int unsigned WindowEndW = 28
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input job_desc_t                    job_i,
    input logic        [WindowLenW-1:0] window_len_i,
    input logic        [WindowEndW-1:0] window_end_i,
    input logic        [           3:0] queue_count_i,
    input logic                         load_ready_i,
    input logic                         load_busy_i,
    input logic                         load_done_i,
    input code_src_e                    head_src_i,
    input logic                         hold_start_i,
    input logic                         abort_cmd_i,
    input cap_status_t                  cap_status_i,
    input logic                         result_full_i,
    input logic                         pass_ready_i,
    input logic                         rd_cmd_ready_i,
    input logic                         blk_ready_i,
    input logic                         res_valid_i,
    input nc_result_t                   res_i,
    input logic                         units_idle_i
);

  localparam int unsigned AgeW = 10;

  `MRJ_RESET_FIRST

  // Unit under proof
  logic      load;
  logic      result_write;
  result_t   result;
  logic      job_start;
  logic      abort;
  logic      job_running;
  logic      mem_running;
  logic      weil_running;
  logic      pass_valid;
  pass_cmd_t pass_cmd;
  logic      rd_cmd_valid;
  slot_cmd_t rd_cmd;
  logic      blk_valid;
  blk_cmd_t  blk_cmd;
  logic      res_ready;

  mrj_ctrl_seq #(
      .WindowLenW(WindowLenW),
      .WindowEndW(WindowEndW)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_i         (job_i),
      .window_len_i  (window_len_i),
      .window_end_i  (window_end_i),
      .queue_count_i (queue_count_i),
      .load_ready_i  (load_ready_i),
      .load_busy_i   (load_busy_i),
      .load_done_i   (load_done_i),
      .head_src_i    (head_src_i),
      .load_o        (load),
      .hold_start_i  (hold_start_i),
      .abort_cmd_i   (abort_cmd_i),
      .cap_status_i  (cap_status_i),
      .result_full_i (result_full_i),
      .result_write_o(result_write),
      .result_o      (result),
      .job_start_o   (job_start),
      .abort_o       (abort),
      .job_running_o (job_running),
      .mem_running_o (mem_running),
      .weil_running_o(weil_running),
      .pass_valid_o  (pass_valid),
      .pass_ready_i  (pass_ready_i),
      .pass_o        (pass_cmd),
      .rd_cmd_valid_o(rd_cmd_valid),
      .rd_cmd_ready_i(rd_cmd_ready_i),
      .rd_cmd_o      (rd_cmd),
      .blk_valid_o   (blk_valid),
      .blk_ready_i   (blk_ready_i),
      .blk_o         (blk_cmd),
      .res_valid_i   (res_valid_i),
      .res_ready_o   (res_ready),
      .res_i         (res_i),
      .units_idle_i  (units_idle_i)
  );

  // Ages of the last abort_o and the last load, saturating
  logic [AgeW-1:0] idle_age_q;
  logic [AgeW-1:0] load_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_age_q <= '1;
      load_age_q <= '1;
    end else begin
      if (abort) begin
        idle_age_q <= '0;
      end else if (idle_age_q != '1) begin
        idle_age_q <= idle_age_q + AgeW'(1);
      end
      if (load) begin
        load_age_q <= '0;
      end else if (load_age_q != '1) begin
        load_age_q <= load_age_q + AgeW'(1);
      end
    end
  end

  `MRJ_ASSUME(UnitsIdleAfterAbort, !rst_ni || 32'(idle_age_q) < IdleLimit || units_idle_i)
  `MRJ_ASSUME(LoadEnds, !rst_ni || 32'(load_age_q) < LoadLimit || !load_busy_i)
  `MRJ_ASSUME(ResultRoom, !rst_ni || !job_running || !result_full_i)
  `MRJ_ASSUME(NoCaptureInJob, !rst_ni || !job_running || !cap_status_i.busy)

  // Cycles from the accepted abort to the result write
  logic            accepted;
  logic            pending_q;
  logic [AgeW-1:0] wait_q;

  assign accepted = u_seq.abort_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      wait_q    <= '0;
    end else if (accepted) begin
      pending_q <= 1'b1;
      wait_q    <= '0;
    end else if (result_write) begin
      pending_q <= 1'b0;
    end else if (pending_q && wait_q != '1) begin
      wait_q <= wait_q + AgeW'(1);
    end
  end

  // The result comes within the bound, with the aborted status
  `MRJ_PROVE(AbortEnds, !rst_ni || !pending_q || 32'(wait_q) + 1 < AbortBound)
  `MRJ_PROVE(AbortStatus, !rst_ni || !pending_q || !result_write || result.status == STATUS_ABORTED)

  // No command to the units while they flush
  `MRJ_PROVE(QuietInAbort,
             !rst_ni || !pending_q || (!pass_valid && !rd_cmd_valid && !blk_valid && !job_start))

  `MRJ_REACH(AbortDone, pending_q && result_write)

  logic unused_outputs;

  assign unused_outputs = ^{job_start, job_running, mem_running, weil_running, pass_valid,
                            pass_cmd, rd_cmd_valid, rd_cmd, blk_valid, blk_cmd, res_ready};

endmodule
