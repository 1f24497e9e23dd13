// Sample port, capture buffer and window replay
//
// The capture side counts every sample strobe, packs the samples of a capture
// eight to a 32-bit word and writes each word once it is full (or when the
// capture ends). The replay side takes one pass command, waits for codegen and
// corr, then streams L segments of M samples at one sample a clock, pausing
// after every segment until corr has written the dump. A word is read from the
// buffer only when the replay enters it, and the read data is registered
// before anything looks at it, so a replayed sample leaves three cycles after
// its read is issued.

`include "mrj_assert.svh"

module mrj_capture
  import mrj_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  job_desc_t                 job_i,
    input  logic                      job_start_i,
    input  logic                      abort_i,
    input  logic                      sample_valid_i,
    input  logic        [SampleW-1:0] sample_i,
    input  logic                      cap_start_i,
    input  logic        [CapLenW-1:0] cap_len_i,
    output cap_status_t               cap_status_o,
    input  logic                      pass_valid_i,
    output logic                      pass_ready_o,
    input  pass_cmd_t                 pass_i,
    input  logic                      line_ready_i,
    input  logic                      acc_ready_i,
    output rep_t                      rep_o,
    input  logic                      dump_done_i,
    output logic                      idle_o
);

  localparam int unsigned SamplesPerWord = 8;
  localparam int unsigned WordW = SampleW * SamplesPerWord;
  localparam int unsigned CapWords = CapSamples / SamplesPerWord;
  localparam int unsigned WordAddrW = $clog2(CapWords);
  localparam int unsigned NibbleW = $clog2(SamplesPerWord);

  typedef enum logic [1:0] {
    REP_IDLE,
    REP_WAIT,
    REP_RUN,
    REP_HOLD
  } rep_state_e;

  // One replayed sample on its way through the read pipeline
  typedef struct packed {
    logic               valid;
    logic               read;
    logic [NibbleW-1:0] nibble;
    logic               seg_last;
    logic               pass_last;
  } rep_slot_t;

  // Sample counter
  logic [31:0] sample_count_d, sample_count_q;

  always_comb begin
    sample_count_d = sample_count_q;
    if (sample_valid_i) begin
      sample_count_d = sample_count_q + 32'd1;
    end
  end

  // Capture
  logic cap_busy_d, cap_busy_q;
  logic cap_valid_d, cap_valid_q;
  logic [CapLenW-1:0] cap_len_d, cap_len_q;
  logic [CapLenW-1:0] cap_count_d, cap_count_q;
  logic [31:0] cap_tag_d, cap_tag_q;
  logic wr_d, wr_q;
  logic wr_last_d, wr_last_q;
  logic [WordAddrW-1:0] wr_addr_d, wr_addr_q;
  logic [WordW-1:0] gather_d, gather_q;
  logic               cap_take;
  logic [NibbleW-1:0] cap_nibble;
  logic               cap_final;

  assign cap_take   = sample_valid_i && cap_busy_q && !abort_i && (cap_count_q != cap_len_q);
  assign cap_nibble = cap_count_q[NibbleW-1:0];
  assign cap_final  = (cap_count_q + CapLenW'(1)) == cap_len_q;

  // The nibbles above the new sample are cleared, so a partial last word
  // holds no stale samples.
  always_comb begin
    gather_d = gather_q;
    if (cap_take) begin
      for (int unsigned k = 0; k < SamplesPerWord; k++) begin
        if (k == 32'(cap_nibble)) begin
          gather_d[k*SampleW+:SampleW] = sample_i;
        end else if (k > 32'(cap_nibble)) begin
          gather_d[k*SampleW+:SampleW] = '0;
        end
      end
    end
  end

  always_comb begin
    cap_busy_d  = cap_busy_q;
    cap_valid_d = cap_valid_q;
    cap_len_d   = cap_len_q;
    cap_count_d = cap_count_q;
    cap_tag_d   = cap_tag_q;
    wr_d        = 1'b0;
    wr_last_d   = 1'b0;
    wr_addr_d   = wr_addr_q;

    if (cap_take) begin
      cap_count_d = cap_count_q + CapLenW'(1);
      if (cap_count_q == '0) begin
        cap_tag_d = sample_count_q;
      end
      if (cap_nibble == NibbleW'(SamplesPerWord - 1) || cap_final) begin
        wr_d      = 1'b1;
        wr_last_d = cap_final;
        wr_addr_d = cap_count_q[NibbleW+:WordAddrW];
      end
    end

    // Done once the last word is written
    if (wr_q && wr_last_q) begin
      cap_busy_d  = 1'b0;
      cap_valid_d = 1'b1;
    end

    // Abort touches the buffer only while a capture runs
    if (abort_i && cap_busy_q) begin
      cap_busy_d  = 1'b0;
      cap_valid_d = 1'b0;
      wr_d        = 1'b0;
      wr_last_d   = 1'b0;
    end

    if (cap_start_i) begin
      cap_busy_d  = 1'b1;
      cap_valid_d = 1'b0;
      cap_len_d   = cap_len_i;
      cap_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
      cap_busy_q     <= 1'b0;
      cap_valid_q    <= 1'b0;
      cap_len_q      <= '0;
      cap_count_q    <= '0;
      cap_tag_q      <= '0;
      wr_q           <= 1'b0;
      wr_last_q      <= 1'b0;
    end else begin
      sample_count_q <= sample_count_d;
      cap_busy_q     <= cap_busy_d;
      cap_valid_q    <= cap_valid_d;
      cap_len_q      <= cap_len_d;
      cap_count_q    <= cap_count_d;
      cap_tag_q      <= cap_tag_d;
      wr_q           <= wr_d;
      wr_last_q      <= wr_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    gather_q  <= gather_d;
    wr_addr_q <= wr_addr_d;
  end

  assign cap_status_o = '{
          busy: cap_busy_q,
          valid: cap_valid_q,
          length: cap_count_q,
          time_tag: cap_tag_q,
          sample_count: sample_count_q
      };

  // Replay control
  rep_state_e rep_state_d, rep_state_q;
  logic [CapAddrW-1:0] rd_ptr_d, rd_ptr_q;
  logic [SegLenW-1:0] seg_left_d, seg_left_q;
  logic [SegCountW-1:0] segs_left_d, segs_left_q;
  logic need_read_d, need_read_q;
  logic issue;
  logic seg_end;
  logic pass_end;
  logic rd_req;

  assign issue = (rep_state_q == REP_RUN);
  assign seg_end = (seg_left_q == '0);
  assign pass_end = seg_end && (segs_left_q == SegCountW'(1));
  assign rd_req = issue && (need_read_q || (rd_ptr_q[NibbleW-1:0] == '0));

  always_comb begin
    rep_state_d = rep_state_q;
    rd_ptr_d    = rd_ptr_q;
    seg_left_d  = seg_left_q;
    segs_left_d = segs_left_q;
    need_read_d = need_read_q;

    unique case (rep_state_q)
      REP_IDLE: begin
        if (pass_valid_i) begin
          rep_state_d = REP_WAIT;
          rd_ptr_d    = pass_i.window_start[CapAddrW-1:0];
          seg_left_d  = job_i.seg_len - SegLenW'(1);
          segs_left_d = job_i.seg_count;
          need_read_d = 1'b1;
        end
      end
      REP_WAIT: begin
        if (line_ready_i && acc_ready_i) begin
          rep_state_d = REP_RUN;
        end
      end
      REP_RUN: begin
        rd_ptr_d    = rd_ptr_q + CapAddrW'(1);
        need_read_d = 1'b0;
        if (seg_end) begin
          rep_state_d = REP_HOLD;
          seg_left_d  = job_i.seg_len - SegLenW'(1);
          segs_left_d = segs_left_q - SegCountW'(1);
        end else begin
          seg_left_d = seg_left_q - SegLenW'(1);
        end
      end
      REP_HOLD: begin
        if (dump_done_i) begin
          rep_state_d = (segs_left_q == '0) ? REP_IDLE : REP_RUN;
        end
      end
      default: rep_state_d = REP_IDLE;
    endcase

    if (abort_i || job_start_i) begin
      rep_state_d = REP_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_state_q <= REP_IDLE;
      rd_ptr_q    <= '0;
      seg_left_q  <= '0;
      segs_left_q <= '0;
      need_read_q <= 1'b0;
    end else begin
      rep_state_q <= rep_state_d;
      rd_ptr_q    <= rd_ptr_d;
      seg_left_q  <= seg_left_d;
      segs_left_q <= segs_left_d;
      need_read_q <= need_read_d;
    end
  end

  assign pass_ready_o = (rep_state_q == REP_IDLE);

  // Buffer RAM, shared by the capture writes and the replay reads
  logic                 ram_req;
  logic [WordAddrW-1:0] ram_addr;
  logic [    WordW-1:0] ram_rdata;

  assign ram_req  = wr_q || rd_req;
  assign ram_addr = wr_q ? wr_addr_q : rd_ptr_q[NibbleW+:WordAddrW];

  mrj_ram_sp #(
      .Words(CapWords),
      .Width(WordW)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (wr_q),
      .addr_i (ram_addr),
      .wdata_i(gather_q),
      .rdata_o(ram_rdata)
  );

  // Read pipeline
  rep_slot_t slot1_d, slot1_q;
  rep_slot_t             slot2_q;
  logic      [WordW-1:0] rdata_q;
  logic [WordW-1:0] word_d, word_q;
  rep_t rep_d, rep_q;

  always_comb begin
    slot1_d = '0;
    if (issue && !abort_i && !job_start_i) begin
      slot1_d = '{
          valid: 1'b1,
          read: rd_req,
          nibble: rd_ptr_q[NibbleW-1:0],
          seg_last: seg_end,
          pass_last: pass_end
      };
    end
  end

  // The macro output goes straight into rdata_q. word_q keeps the word for
  // the later samples, because the macro output is not held.
  always_comb begin
    word_d = slot2_q.read ? rdata_q : word_q;
    rep_d  = '0;
    if (slot2_q.valid && !abort_i && !job_start_i) begin
      rep_d = '{
          valid: 1'b1,
          sample : word_d[slot2_q.nibble*SampleW+:SampleW],
          seg_last: slot2_q.seg_last,
          pass_last: slot2_q.pass_last
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot1_q <= '0;
      slot2_q <= '0;
      rep_q   <= '0;
    end else begin
      slot1_q <= slot1_d;
      slot2_q <= (abort_i || job_start_i) ? '0 : slot1_q;
      rep_q   <= rep_d;
    end
  end

  always_ff @(posedge clk_i) begin
    rdata_q <= ram_rdata;
    word_q  <= word_d;
  end

  assign rep_o = rep_q;

  assign idle_o = (rep_state_q == REP_IDLE) && !slot1_q.valid && !slot2_q.valid &&
      !rep_q.valid && !cap_busy_q && !wr_q;

  // Fields this unit leaves alone
  logic unused_inputs;
  assign unused_inputs = ^{
          job_i,
          pass_i.seek,
          pass_i.first_window,
          pass_i.group_phase,
          pass_i.carr_word,
          pass_i.code_word,
          pass_i.subcarrier,
          pass_i.window_start
      };

  // Assertions
  `MRJ_STATIC_ASSERT(BufferWords, CapSamples % SamplesPerWord == 0)
  `MRJ_STATIC_ASSERT(WindowFits, CapAddrW <= $bits(pass_i.window_start))

  `MRJ_ASSERT_KNOWN(RepKnown, rep_o)
  `MRJ_ASSERT_KNOWN(CapStatusKnown, cap_status_o)
  `MRJ_ASSERT_KNOWN(PassReadyKnown, pass_ready_o)
  `MRJ_ASSERT_KNOWN(IdleKnown, idle_o)
  `MRJ_ASSERT_KNOWN(SampleValidKnown, sample_valid_i)
  `MRJ_ASSERT(CapLenInRange, cap_start_i |-> cap_len_i != '0 && 32'(cap_len_i) <= CapSamples)
  `MRJ_ASSERT(CapStartWhenFree, cap_start_i |-> !cap_busy_q && rep_state_q == REP_IDLE)
  `MRJ_ASSERT(PassWhenReady, pass_valid_i |-> pass_ready_o)
  `MRJ_ASSERT(NoPassDuringCapture, pass_valid_i |-> !cap_busy_q)
  `MRJ_ASSERT(DumpDoneWhenHeld, dump_done_i |-> rep_state_q == REP_HOLD)
  `MRJ_ASSERT(NoReadDuringWrite, !(wr_q && rd_req))
  `MRJ_ASSERT(CountBounded, cap_count_q <= cap_len_q || !cap_busy_q)
  `MRJ_ASSERT(ValidImpliesFull, cap_valid_q |-> cap_count_q == cap_len_q)
  `MRJ_ASSERT(FlagsNeedValid, !rep_o.valid |-> !rep_o.seg_last && !rep_o.pass_last)
  `MRJ_ASSERT(PassLastIsSegLast, rep_o.pass_last |-> rep_o.seg_last)
  `MRJ_ASSERT(GapAfterSegment, rep_o.seg_last |=> !rep_o.valid)
  `MRJ_ASSERT(IdleAfterAbort, abort_i |=> ##[0:63] idle_o)

  `MRJ_COVER(StartMidWord, pass_valid_i && pass_i.window_start[NibbleW-1:0] != '0)
  `MRJ_COVER(PartialLastWord, wr_q && wr_last_q && cap_len_q[NibbleW-1:0] != '0)
  `MRJ_COVER(AbortInReplay, abort_i && rep_state_q == REP_RUN)
  `MRJ_COVER(AbortInCapture, abort_i && cap_busy_q)

endmodule
