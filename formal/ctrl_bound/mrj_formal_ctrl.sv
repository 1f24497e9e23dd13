// Control unit rules that the sequencer and unit proofs assume: a job load
// ends within LoadLimit cycles and the descriptor holds still during a job,
// or, with Starts set, a capture starts only on an idle engine, neither a
// capture nor a full result FIFO meets a running job, and no job or capture
// starts with an abort. APB transfers follow the protocol, the capture flags
// busy from the cycle after cap_start_o until it ends or is aborted, and every
// other datapath input is free.

`include "mrj_formal.svh"

module mrj_formal_ctrl
  import mrj_pkg::*;
#(
    parameter  int unsigned LoadLimit = 16,
    parameter  bit          Starts    = 1'b0,
    localparam int unsigned AgeW      = 6
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic       [ApbAddrW-1:0] paddr_i,
    input logic                      pwrite_i,
    input logic       [ApbDataW-1:0] pwdata_i,
    input logic       [         3:0] pstrb_i,
    input logic                      cap_end_i,
    input logic                      cap_valid_i,
    input logic       [ CapLenW-1:0] cap_length_i,
    input logic                      pass_ready_i,
    input logic                      rd_cmd_ready_i,
    input logic                      blk_ready_i,
    input logic                      res_valid_i,
    input nc_result_t                res_i,
    input logic                      mem_req_ready_i,
    input logic                      mem_rsp_valid_i,
    input logic       [        31:0] mem_rsp_rdata_i,
    input logic       [   ChipW-1:0] table_prime_i,
    input logic                      table_valid_i,
    input logic                      table_building_i,
    input logic                      units_idle_i
);

  `MRJ_RESET_FIRST

  // APB master side: the transfer holds its address, data and strobes until
  // pready_o, and penable follows the setup cycle
  logic pready;
  logic in_transfer_q;
  logic penable;
  logic [ApbAddrW-1:0] paddr_q;
  logic pwrite_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [3:0] pstrb_q;

  assign penable = psel_i && in_transfer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_transfer_q <= 1'b0;
      paddr_q       <= '0;
      pwrite_q      <= 1'b0;
      pwdata_q      <= '0;
      pstrb_q       <= '0;
    end else begin
      in_transfer_q <= psel_i && !(penable && pready);
      paddr_q       <= paddr_i;
      pwrite_q      <= pwrite_i;
      pwdata_q      <= pwdata_i;
      pstrb_q       <= pstrb_i;
    end
  end

  logic apb_held;

  assign apb_held = psel_i && paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q &&
                    pstrb_i == pstrb_q;

  `MRJ_ASSUME(ApbHeld, !rst_ni || !in_transfer_q || apb_held)

  // Capture flags
  cap_status_t cap_status;
  logic        cap_start;
  logic        abort;
  logic        cap_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_busy_q <= 1'b0;
    end else if (cap_start) begin
      cap_busy_q <= 1'b1;
    end else if (abort || cap_end_i) begin
      cap_busy_q <= 1'b0;
    end
  end

  assign cap_status = '{
          busy: cap_busy_q,
          valid: cap_valid_i,
          length: cap_length_i,
          time_tag: '0,
          sample_count: '0
      };

  // Unit under proof
  logic      [ApbDataW-1:0] prdata;
  logic                     pslverr;
  logic                     irq;
  job_desc_t                job;
  logic                     job_start;
  logic      [ CapLenW-1:0] cap_len;
  logic                     pass_valid;
  pass_cmd_t                pass_cmd;
  logic                     rd_cmd_valid;
  slot_cmd_t                rd_cmd;
  logic                     blk_valid;
  blk_cmd_t                 blk_cmd;
  logic                     res_ready;
  logic                     mem_req_valid;
  mem_req_t                 mem_req;

  mrj_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (3'b0),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .job_o           (job),
      .job_start_o     (job_start),
      .abort_o         (abort),
      .cap_start_o     (cap_start),
      .cap_len_o       (cap_len),
      .cap_status_i    (cap_status),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready_i),
      .pass_o          (pass_cmd),
      .rd_cmd_valid_o  (rd_cmd_valid),
      .rd_cmd_ready_i  (rd_cmd_ready_i),
      .rd_cmd_o        (rd_cmd),
      .blk_valid_o     (blk_valid),
      .blk_ready_i     (blk_ready_i),
      .blk_o           (blk_cmd),
      .res_valid_i     (res_valid_i),
      .res_ready_o     (res_ready),
      .res_i           (res_i),
      .mem_req_valid_o (mem_req_valid),
      .mem_req_ready_i (mem_req_ready_i),
      .mem_req_o       (mem_req),
      .mem_rsp_valid_i (mem_rsp_valid_i),
      .mem_rsp_rdata_i (mem_rsp_rdata_i),
      .table_prime_i   (table_prime_i),
      .table_valid_i   (table_valid_i),
      .table_building_i(table_building_i),
      .units_idle_i    (units_idle_i)
  );

  logic job_running;
  logic loading;
  logic load;
  logic load_busy;
  logic result_room;

  assign job_running = u_ctrl.job_running;
  assign loading     = (u_ctrl.u_seq.state_q == 3'd1);
  assign load        = u_ctrl.load;
  assign load_busy   = u_ctrl.load_busy;
  assign result_room = u_ctrl.result_room;

  // Age of the last load, saturating
  logic [AgeW-1:0] load_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_age_q <= '1;
    end else if (load) begin
      load_age_q <= '0;
    end else if (load_age_q != '1) begin
      load_age_q <= load_age_q + AgeW'(1);
    end
  end

  // Starts: neither a capture nor a full result FIFO meets a running job, and
  // a capture starts only on an idle engine and never with an abort, nor does
  // a job start with one
  if (Starts) begin : g_starts
    `MRJ_PROVE(NoCaptureInJob, !rst_ni || !job_running || !cap_status.busy)
    `MRJ_PROVE(ResultRoom, !rst_ni || !job_running || result_room)
    `MRJ_PROVE(CaptureStartFree, !rst_ni || !cap_start || (!job_running && !cap_status.busy))
    `MRJ_PROVE(CaptureStartNoAbort, !rst_ni || !cap_start || !abort)
    `MRJ_PROVE(JobStartNoAbort, !rst_ni || !job_start || !abort)
    `MRJ_PROVE(HelperResultCount, !rst_ni || u_ctrl.u_results.count_q <= 3'd4)
  end else begin : g_load
    // The load ends within the limit, also when an abort meets it, and the
    // descriptor holds still from the end of the load to the result
    job_desc_t job_q;
    logic      settled_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_q     <= '0;
        settled_q <= 1'b0;
      end else begin
        job_q     <= job;
        settled_q <= job_running && !load_busy;
      end
    end

    `MRJ_PROVE(LoadEnds, !rst_ni || 32'(load_age_q) < LoadLimit || !load_busy)
    `MRJ_PROVE(LoadDone, !rst_ni || 32'(load_age_q) < LoadLimit || !loading)
    `MRJ_PROVE(JobStable, !rst_ni || !settled_q || !job_running || job == job_q)
  end

  `MRJ_REACH(CaptureStarts, cap_start)
  `MRJ_REACH(AbortInLoad, loading && u_ctrl.u_seq.abort_job)

  logic unused_outputs;

  assign unused_outputs = ^{prdata, pslverr, irq, cap_len, pass_valid, pass_cmd, rd_cmd_valid,
                            rd_cmd, blk_valid, blk_cmd, res_ready, mem_req_valid, mem_req};

endmodule
