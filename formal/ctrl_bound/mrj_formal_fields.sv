// Every job carries fields inside the push ranges from the end of its load to
// its result. We shadow one queue entry, chosen freely, from the RAM writes and
// model the RAM's read register for that entry only, so the proof follows what
// the push checks accepted through the RAM into job_o. APB transfers follow the
// protocol and every other input is free.

`include "mrj_formal.svh"

module mrj_formal_fields
  import mrj_pkg::*;
#(
    localparam int unsigned EntryWords = 8,
    localparam int unsigned WordW      = 64,
    localparam int unsigned PtrW       = $clog2(QueueDepth),
    localparam int unsigned WordSelW   = $clog2(EntryWords)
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
    input logic                      units_idle_i,
    input logic       [    PtrW-1:0] watch_i
);

  `MRJ_RESET_FIRST

  // Push ranges of the specification
  function automatic logic fields_legal(job_desc_t job);
    logic [PointW:0] points;
    logic [PhaseW-1:0] two_c;

    unique case (job.fft_size)
      FFT_16:  points = (PointW + 1)'(16);
      FFT_32:  points = (PointW + 1)'(32);
      FFT_64:  points = (PointW + 1)'(64);
      default: points = '0;
    endcase
    two_c = {job.code_len, 1'b0};

    fields_legal = job.code_src inside {CODE_LFSR, CODE_WEIL, CODE_MEMORY} &&
        job.subcarrier inside {SUB_NONE, SUB_SINE, SUB_COSINE} &&
        (!job.scpc || job.subcarrier != SUB_NONE) &&
        job.code_len != '0 &&
        (job.code_src != CODE_MEMORY || 32'(job.code_len) <= MemCodeChips) &&
        (job.code_src != CODE_WEIL || (job.code_len >= ChipW'(4) &&
                                       job.weil_prime >= ChipW'(3) && job.weil_prime[0])) &&
        32'(job.seg_len) >= MinSegLen && 32'(job.seg_len) <= MaxSegLen &&
        points != '0 &&
        job.seg_count != '0 && 32'(job.seg_count) <= MaxSegs &&
        {1'b0, job.seg_count} <= points &&
        job.repeats != '0 &&
        job.freq_count != '0 &&
        job.freq_step_bins >= PointW'(2) && !job.freq_step_bins[0] &&
        {1'b0, job.freq_step_bins} <= points &&
        ({1'b0, job.freq_step_bins} != points || {1'b0, job.seg_count} == points) &&
        job.phase_start < two_c &&
        job.phase_count != '0 && job.phase_count <= two_c;
  endfunction

  // APB master side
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

  // Queue and register state
  localparam logic [2:0] PushIdle = 3'd0;
  localparam logic [2:0] PushFields = 3'd1;
  localparam logic [2:0] PushProduct = 3'd2;
  localparam logic [2:0] PushWrite = 3'd6;
  localparam logic [2:0] ApbPush = 3'd2;
  localparam logic [2:0] SeqCheck = 3'd2;
  localparam logic [2:0] SeqStart = 3'd3;
  localparam logic [2:0] SeqRun = 3'd4;

  logic      [         2:0]                  push_state;
  logic      [         2:0]                  apb_state;
  logic      [         2:0]                  seq_state;
  job_desc_t                                 stage;
  logic      [EntryWords-1:0][WordW-1:0]     stage_words;
  logic      [    PtrW-1:0]                  wr_ptr;
  logic      [    PtrW-1:0]                  rd_ptr;
  logic      [         3:0]                  count;
  logic      [QueueDepth-1:0]                held;
  logic      [WordSelW-1:0]                  write_word;
  logic                                      load;
  logic                                      load_busy;
  logic                                      load_active;
  logic      [    PtrW-1:0]                  load_ptr;
  logic      [WordSelW-1:0]                  load_word;
  logic                                      capture;
  logic      [WordSelW-1:0]                  capture_word;
  logic      [EntryWords-1:0][WordW-1:0]     job_words;
  logic                                      job_running;

  assign push_state   = u_ctrl.u_queue.push_state_q;
  assign apb_state    = u_ctrl.u_regs.state_q;
  assign seq_state    = u_ctrl.u_seq.state_q;
  assign stage        = u_ctrl.u_queue.stage_i;
  assign stage_words  = u_ctrl.u_queue.stage_words;
  assign wr_ptr       = u_ctrl.u_queue.wr_ptr_q;
  assign rd_ptr       = u_ctrl.u_queue.rd_ptr_q;
  assign count        = u_ctrl.u_queue.count_q;
  assign held         = u_ctrl.u_queue.held_q;
  assign write_word   = u_ctrl.u_queue.write_word_q;
  assign load         = u_ctrl.u_queue.load_i;
  assign load_busy    = u_ctrl.u_queue.load_busy_o;
  assign load_active  = u_ctrl.u_queue.load_active_q;
  assign load_ptr     = u_ctrl.u_queue.load_ptr_q;
  assign load_word    = u_ctrl.u_queue.load_word_q;
  assign capture      = u_ctrl.u_queue.capture_q;
  assign capture_word = u_ctrl.u_queue.capture_word_q;
  assign job_words    = u_ctrl.u_queue.job_words_q;
  assign job_running  = u_ctrl.job_running;

  // Watched entry, fixed for the trace
  logic [PtrW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  `MRJ_ASSUME(WatchFixed, formal_first_q || watch_i == watch_q)

  // Shadow of the watched entry
  logic                                  ram_req;
  logic                                  ram_we;
  logic [PtrW+WordSelW-1:0]              ram_addr;
  logic [           WordW-1:0]           ram_wdata;
  logic [           WordW-1:0]           ram_rdata;
  logic [      EntryWords-1:0][WordW-1:0] shadow_q;

  assign ram_req   = u_ctrl.u_queue.ram_req;
  assign ram_we    = u_ctrl.u_queue.ram_we;
  assign ram_addr  = u_ctrl.u_queue.ram_addr;
  assign ram_wdata = u_ctrl.u_queue.ram_wdata;
  assign ram_rdata = u_ctrl.u_queue.ram_rdata;

  always_ff @(posedge clk_i) begin
    if (ram_req && ram_we && ram_addr[WordSelW+:PtrW] == watch_q) begin
      shadow_q[ram_addr[WordSelW-1:0]] <= ram_wdata;
    end
  end

  // The read data register is cut, so we give it back the RAM's behaviour for
  // reads of the watched entry. Reads of other entries return any value.
  logic                read_watch_q;
  logic [WordSelW-1:0] read_word_q;
  logic [   WordW-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (ram_req && !ram_we) begin
      read_watch_q <= (ram_addr[WordSelW+:PtrW] == watch_q);
      read_word_q  <= ram_addr[WordSelW-1:0];
      read_data_q  <= shadow_q[ram_addr[WordSelW-1:0]];
    end
  end

  `MRJ_ASSUME(RamRead, !read_watch_q || ram_rdata == read_data_q)

  // Entry as the last load found it, and the words captured since
  logic [EntryWords-1:0][WordW-1:0] copy_q;
  logic [EntryWords-1:0]            filled_q;
  logic                             seen_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      copy_q <= shadow_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      seen_q   <= 1'b0;
    end else if (load) begin
      filled_q <= '0;
      seen_q   <= 1'b1;
    end else if (capture) begin
      filled_q[capture_word] <= 1'b1;
    end
  end

  job_desc_t shadow_job;
  job_desc_t copy_job;
  logic      watched_load;

  assign shadow_job   = job_desc_t'(shadow_q);
  assign copy_job     = job_desc_t'(copy_q);
  assign watched_load = seen_q && load_ptr == watch_q;

  // The rule: from the end of its load to its result, every job is legal
  `MRJ_PROVE(JobFieldsLegal, !rst_ni || !job_running || load_busy || !watched_load ||
                             fields_legal(job))
  `MRJ_PROVE(JobLoaded, !rst_ni || !job_running || seen_q)
  `MRJ_PROVE(LoadedAtStart, !rst_ni || !(seq_state inside {SeqCheck, SeqStart, SeqRun}) ||
                            !load_busy)

  // Push checks
  `MRJ_PROVE(PushHoldsApb, !rst_ni || push_state == PushIdle || apb_state == ApbPush)
  `MRJ_PROVE(PushDoneIdle, !rst_ni || !u_ctrl.u_queue.push_done_q || push_state == PushIdle)
  `MRJ_PROVE(PushStateValid, !rst_ni || push_state != 3'd7)
  `MRJ_PROVE(PushChecked, !rst_ni || push_state inside {PushIdle, PushFields} ||
                          u_ctrl.u_queue.field_bad_q == u_ctrl.u_queue.field_bad)
  `MRJ_PROVE(PushPassed, !rst_ni || push_state inside {PushIdle, PushFields, PushProduct} ||
                         !u_ctrl.u_queue.field_bad_q)
  `MRJ_PROVE(AcceptedLegal, !rst_ni || push_state inside {PushIdle, PushFields, PushProduct} ||
                            fields_legal(stage))

  // Queue occupancy
  `MRJ_PROVE(CountRange, !rst_ni || 32'(count) <= QueueDepth)
  `MRJ_PROVE(WritePointer, !rst_ni || wr_ptr == rd_ptr + count[PtrW-1:0])
  `MRJ_PROVE(PushRoom, !rst_ni || push_state == PushIdle || 32'(count) < QueueDepth)
  `MRJ_PROVE(PortFree, !rst_ni || push_state != PushWrite || !load_active)

  for (genvar i = 0; i < QueueDepth; i++) begin : g_held
    `MRJ_PROVE(HeldEntry, !rst_ni || held[i] == ({1'b0, PtrW'(i) - rd_ptr} < count))
  end

  // Writes of the watched entry
  for (genvar i = 0; i < EntryWords; i++) begin : g_written
    `MRJ_PROVE(WrittenWord, !rst_ni || push_state != PushWrite || wr_ptr != watch_q ||
                            32'(write_word) <= i || shadow_q[i] == stage_words[i])
  end

  `MRJ_PROVE(HeldLegal, !rst_ni || !held[watch_q] || fields_legal(shadow_job))

  // Load of the watched entry
  `MRJ_PROVE(CopyLegal, !rst_ni || !watched_load || fields_legal(copy_job))
  `MRJ_PROVE(CopyInRam, !rst_ni || !load_active || !watched_load || shadow_q == copy_q)
  `MRJ_PROVE(CaptureRead, !rst_ni || !capture || !watched_load ||
                          (read_watch_q && read_word_q == capture_word &&
                           read_data_q == copy_q[capture_word]))

  logic [EntryWords-1:0] below_capture;

  assign below_capture = (EntryWords'(1) << capture_word) - EntryWords'(1);

  `MRJ_PROVE(LoadStep, !rst_ni || !load_active ||
                       (load_word == '0 ? !capture :
                        capture && capture_word == load_word - WordSelW'(1)))
  `MRJ_PROVE(LoadDoneLast, !rst_ni || !u_ctrl.u_queue.load_done_q || (!load_active && !capture))
  `MRJ_PROVE(LoadTail, !rst_ni || load_active || !capture ||
                       capture_word == WordSelW'(EntryWords - 1))
  `MRJ_PROVE(FilledInLoad, !rst_ni || !(load_active || capture) ||
                           filled_q == (capture ? below_capture : '0))
  `MRJ_PROVE(FilledAfterLoad, !rst_ni || load_active || capture || !seen_q || filled_q == '1)

  for (genvar i = 0; i < EntryWords; i++) begin : g_filled
    `MRJ_PROVE(FilledWord, !rst_ni || !filled_q[i] || !watched_load || job_words[i] == copy_q[i])
  end

  `MRJ_REACH(WatchedJobStarts, job_start && load_ptr == watch_q)

  logic unused_outputs;

  assign unused_outputs = ^{prdata, pslverr, irq, cap_len, pass_valid, pass_cmd, rd_cmd_valid,
                            rd_cmd, blk_valid, blk_cmd, res_ready, mem_req_valid, mem_req};

endmodule
