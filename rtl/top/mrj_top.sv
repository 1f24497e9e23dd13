// Acquisition engine top level: reset synchronizer, control and the six datapath units

`include "mrj_assert.svh"

module mrj_top
  import mrj_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                sample_valid_i,
    input  logic [ SampleW-1:0] sample_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  logic rst_n;

  mrj_rst_sync #(
      .Stages(2)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Job broadcast
  job_desc_t job;
  logic job_start;
  logic abort;

  // Capture
  logic cap_start;
  logic [CapLenW-1:0] cap_len;
  cap_status_t cap_status;

  // Pass commands
  logic pass_valid;
  logic pass_ready;
  logic pass_fire;
  pass_cmd_t pass;
  logic capture_pass_ready;
  logic wipeoff_pass_ready;
  logic codegen_pass_ready;
  logic corr_pass_ready;

  // Replay datapath
  logic line_ready;
  logic acc_ready;
  logic dump_done;
  rep_t rep;
  mix_t mix;
  logic [StepW-1:0] step;
  logic [NumBranches-1:0] replica;

  // Back end
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  slot_cmd_t rd_cmd;
  logic fft_in_valid;
  logic fft_in_ready;
  fft_in_t fft_in;
  logic fft_out_valid;
  logic fft_out_ready;
  fft_out_t fft_out;
  logic blk_valid;
  logic blk_ready;
  blk_cmd_t blk;
  logic res_valid;
  logic res_ready;
  nc_result_t res;
  logic coh_sat;
  logic fft_sat;

  // Code memories
  logic mem_req_valid;
  logic mem_req_ready;
  mem_req_t mem_req;
  logic mem_rsp_valid;
  logic [31:0] mem_rsp_rdata;
  logic [ChipW-1:0] table_prime;
  logic table_valid;
  logic table_building;

  // Idle flags
  logic capture_idle;
  logic wipeoff_idle;
  logic codegen_idle;
  logic corr_idle;
  logic fft_idle;
  logic noncoh_idle;
  logic units_idle;

  assign pass_ready = capture_pass_ready && wipeoff_pass_ready && codegen_pass_ready && corr_pass_ready;
  assign pass_fire = pass_valid && pass_ready;
  assign units_idle = capture_idle && wipeoff_idle && codegen_idle && corr_idle && fft_idle && noncoh_idle;

  mrj_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .job_o           (job),
      .job_start_o     (job_start),
      .abort_o         (abort),
      .cap_start_o     (cap_start),
      .cap_len_o       (cap_len),
      .cap_status_i    (cap_status),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_o          (pass),
      .rd_cmd_valid_o  (rd_cmd_valid),
      .rd_cmd_ready_i  (rd_cmd_ready),
      .rd_cmd_o        (rd_cmd),
      .blk_valid_o     (blk_valid),
      .blk_ready_i     (blk_ready),
      .blk_o           (blk),
      .res_valid_i     (res_valid),
      .res_ready_o     (res_ready),
      .res_i           (res),
      .mem_req_valid_o (mem_req_valid),
      .mem_req_ready_i (mem_req_ready),
      .mem_req_o       (mem_req),
      .mem_rsp_valid_i (mem_rsp_valid),
      .mem_rsp_rdata_i (mem_rsp_rdata),
      .table_prime_i   (table_prime),
      .table_valid_i   (table_valid),
      .table_building_i(table_building),
      .units_idle_i    (units_idle)
  );

  mrj_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_i         (job),
      .job_start_i   (job_start),
      .abort_i       (abort),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .cap_start_i   (cap_start),
      .cap_len_i     (cap_len),
      .cap_status_o  (cap_status),
      .pass_valid_i  (pass_fire),
      .pass_ready_o  (capture_pass_ready),
      .pass_i        (pass),
      .line_ready_i  (line_ready),
      .acc_ready_i   (acc_ready),
      .rep_o         (rep),
      .dump_done_i   (dump_done),
      .idle_o        (capture_idle)
  );

  mrj_wipeoff u_wipeoff (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .job_i       (job),
      .job_start_i (job_start),
      .abort_i     (abort),
      .pass_ready_o(wipeoff_pass_ready),
      .pass_valid_i(pass_fire),
      .pass_i      (pass),
      .rep_i       (rep),
      .mix_o       (mix),
      .step_o      (step),
      .idle_o      (wipeoff_idle)
  );

  mrj_codegen u_codegen (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .abort_i         (abort),
      .pass_ready_o    (codegen_pass_ready),
      .pass_valid_i    (pass_fire),
      .pass_i          (pass),
      .line_ready_o    (line_ready),
      .step_i          (step),
      .replica_o       (replica),
      .mem_req_valid_i (mem_req_valid),
      .mem_req_ready_o (mem_req_ready),
      .mem_req_i       (mem_req),
      .mem_rsp_valid_o (mem_rsp_valid),
      .mem_rsp_rdata_o (mem_rsp_rdata),
      .table_prime_o   (table_prime),
      .table_valid_o   (table_valid),
      .table_building_o(table_building),
      .idle_o          (codegen_idle)
  );

  mrj_corr u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_i         (job),
      .job_start_i   (job_start),
      .abort_i       (abort),
      .pass_ready_o  (corr_pass_ready),
      .pass_valid_i  (pass_fire),
      .pass_i        (pass),
      .acc_ready_o   (acc_ready),
      .mix_i         (mix),
      .replica_i     (replica),
      .dump_done_o   (dump_done),
      .rd_cmd_valid_i(rd_cmd_valid),
      .rd_cmd_ready_o(rd_cmd_ready),
      .rd_cmd_i      (rd_cmd),
      .fft_valid_o   (fft_in_valid),
      .fft_ready_i   (fft_in_ready),
      .fft_o         (fft_in),
      .sat_o         (coh_sat),
      .idle_o        (corr_idle)
  );

  mrj_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .job_i      (job),
      .job_start_i(job_start),
      .abort_i    (abort),
      .in_valid_i (fft_in_valid),
      .in_ready_o (fft_in_ready),
      .in_i       (fft_in),
      .out_valid_o(fft_out_valid),
      .out_ready_i(fft_out_ready),
      .out_o      (fft_out),
      .sat_o      (fft_sat),
      .idle_o     (fft_idle)
  );

  mrj_noncoh u_noncoh (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .job_i      (job),
      .job_start_i(job_start),
      .abort_i    (abort),
      .blk_valid_i(blk_valid),
      .blk_ready_o(blk_ready),
      .blk_i      (blk),
      .in_valid_i (fft_out_valid),
      .in_ready_o (fft_out_ready),
      .in_i       (fft_out),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o      (res),
      .coh_sat_i  (coh_sat),
      .fft_sat_i  (fft_sat),
      .idle_o     (noncoh_idle)
  );

  // Every unit is idle within 64 cycles of an abort, unless something new
  // begins first: a job start, a capture start or another abort, which may all
  // follow an abort legally and keep units busy
`ifdef MRJ_ASSERTIONS_ON
  logic new_work;

  assign new_work = job_start || cap_start || abort;

  `MRJ_ASSERT(AbortReachesIdle, abort |=> ##[0:63] (units_idle || new_work))
`endif
  `MRJ_ASSERT_KNOWN(PreadyKnown, pready_o)
  `MRJ_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
