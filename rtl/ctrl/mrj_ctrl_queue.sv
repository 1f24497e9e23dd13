// Job queue of the control unit
//
// A push runs the push checks over a few cycles, then writes the staged
// descriptor into one 64 x 64 masked RAM, eight words an entry, together with
// the window length L x M and the window end computed during the checks. A job
// start pops the head at once and reads its eight words into the descriptor
// register that drives the units. Push writes and start reads share the single
// RAM port, and whichever begins first runs to completion.

`include "mrj_assert.svh"

module mrj_ctrl_queue
  import mrj_pkg::*;
#(
    localparam int unsigned WindowLenW = 19,
    localparam int unsigned WindowEndW = 28
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  job_desc_t                  stage_i,
    input  logic                       push_start_i,
    output logic                       push_done_o,
    output err_e                       push_err_o,
    input  logic                       flush_i,
    output logic      [           3:0] flushed_o,
    input  logic                       load_i,
    output logic                       load_ready_o,
    output logic                       load_done_o,
    output logic                       load_busy_o,
    output code_src_e                  head_src_o,
    output logic                       mem_used_o,
    output logic      [           3:0] count_o,
    output job_desc_t                  job_o,
    output logic      [WindowLenW-1:0] window_len_o,
    output logic      [WindowEndW-1:0] window_end_o
);

  localparam int unsigned EntryWords = 8;
  localparam int unsigned WordW = 64;
  localparam int unsigned EntryW = EntryWords * WordW;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned WordSelW = $clog2(EntryWords);
  localparam int unsigned RamAddrW = PtrW + WordSelW;
  localparam int unsigned PadW = EntryW - WindowEndW - WindowLenW - $bits(job_desc_t);
  localparam int unsigned StepByteW = 8;
  localparam int unsigned StepBytes = 4;
  localparam int unsigned ByteProductW = PointW + 1 + StepByteW;
  localparam int unsigned TopProductW = ByteProductW + 1;
  localparam int unsigned HalfSumW = TopProductW + StepByteW + 1;
  localparam int unsigned HalfW = 2 * StepByteW;

  typedef struct packed {
    logic [PadW-1:0]       pad;
    logic [WindowEndW-1:0] window_end;
    logic [WindowLenW-1:0] window_len;
    job_desc_t             desc;
  } entry_t;

  typedef enum logic [2:0] {
    PUSH_IDLE,
    PUSH_FIELDS,
    PUSH_PRODUCT,
    PUSH_SUM,
    PUSH_WORDS,
    PUSH_LIMIT,
    PUSH_WRITE
  } push_state_e;

  // Field checks
  logic [PhaseW-1:0] two_c;
  logic [  PointW:0] fft_n;
  logic              fft_n_valid;
  logic              tiled;
  logic              field_bad;

  assign two_c = {stage_i.code_len, 1'b0};
  assign fft_n_valid = (stage_i.fft_size != 2'd3);
  assign fft_n = (PointW + 1)'(16) << stage_i.fft_size;
  assign tiled = fft_n_valid && ({1'b0, stage_i.freq_step_bins} == fft_n);

  always_comb begin
    field_bad = 1'b0;

    // Code
    if (stage_i.code_src == 2'd3 || stage_i.subcarrier == 2'd3) begin
      field_bad = 1'b1;
    end
    if (stage_i.scpc && stage_i.subcarrier == SUB_NONE) begin
      field_bad = 1'b1;
    end
    if (stage_i.code_len == '0) begin
      field_bad = 1'b1;
    end
    if (stage_i.code_src == CODE_MEMORY && 32'(stage_i.code_len) > MemCodeChips) begin
      field_bad = 1'b1;
    end
    if (stage_i.code_src == CODE_WEIL && (stage_i.weil_prime < ChipW'(3) || !stage_i.weil_prime[0])) begin
      field_bad = 1'b1;
    end
    // The table streams cannot keep up with three quarters a sample on shorter Weil codes
    if (stage_i.code_src == CODE_WEIL && stage_i.code_len < ChipW'(4)) begin
      field_bad = 1'b1;
    end

    // Segments and repeats
    if (32'(stage_i.seg_len) < MinSegLen || 32'(stage_i.seg_len) > MaxSegLen) begin
      field_bad = 1'b1;
    end
    if (stage_i.seg_count == '0 || 32'(stage_i.seg_count) > MaxSegs) begin
      field_bad = 1'b1;
    end
    if (!fft_n_valid || {1'b0, stage_i.seg_count} > fft_n) begin
      field_bad = 1'b1;
    end
    if (stage_i.repeats == '0) begin
      field_bad = 1'b1;
    end

    // Frequency points
    if (stage_i.freq_count == '0) begin
      field_bad = 1'b1;
    end
    if (stage_i.freq_step_bins == '0 || stage_i.freq_step_bins[0] ||
        {1'b0, stage_i.freq_step_bins} > fft_n) begin
      field_bad = 1'b1;
    end
    // Tiled points need L = N. A zero-padded frame spreads a signal at one
    // edge of a tiled point into the bins next to the opposite edge.
    if (tiled && {1'b0, stage_i.seg_count} < fft_n) begin
      field_bad = 1'b1;
    end

    // Phases
    if (stage_i.phase_start >= two_c) begin
      field_bad = 1'b1;
    end
    if (stage_i.phase_count == '0 || stage_i.phase_count > two_c) begin
      field_bad = 1'b1;
    end
  end

  // Push sequence
  push_state_e push_state_d, push_state_q;
  logic field_bad_d, field_bad_q;
  logic tiled_d, tiled_q;
  logic [PointW:0] top_point_d, top_point_q;
  logic [WindowLenW-1:0] window_len_d, window_len_q;
  logic [StepBytes-2:0][ByteProductW-1:0] byte_product_d, byte_product_q;
  logic signed [TopProductW-1:0] top_product_d, top_product_q;
  logic [HalfSumW-1:0] sum_low_d, sum_low_q;
  logic signed [HalfSumW-1:0] sum_high_d, sum_high_q;
  logic [31:0] step_back;
  logic signed [HalfW:0] back_low_d, back_low_q;
  logic signed [HalfW+1:0] back_high_d, back_high_q;
  logic [WindowEndW-1:0] span_d, span_q;
  logic signed [41:0] word_high_d, word_high_q;
  logic signed [41:0] word_low_d, word_low_q;
  logic [WindowEndW-1:0] window_end_d, window_end_q;
  logic [WordSelW-1:0] write_word_d, write_word_q;
  logic push_done_d, push_done_q;
  err_e push_err_d, push_err_q;
  logic               commit;
  logic               word_bad;
  logic signed [41:0] word_limit;
  logic               load_active_q;

  assign word_limit = stage_i.scpc ? 42'(ScpcCodeWordMax) : 42'(CodeWordMax);
  assign word_bad = (word_high_q < 0) || (word_high_q > word_limit) ||
                    (word_low_q < 0) || (word_low_q > word_limit);

  assign step_back = tiled_q ? stage_i.code_step : '0;

  always_comb begin
    push_state_d   = push_state_q;
    field_bad_d    = field_bad_q;
    tiled_d        = tiled_q;
    top_point_d    = top_point_q;
    window_len_d   = window_len_q;
    byte_product_d = byte_product_q;
    top_product_d  = top_product_q;
    sum_low_d      = sum_low_q;
    sum_high_d     = sum_high_q;
    back_low_d     = back_low_q;
    back_high_d    = back_high_q;
    span_d         = span_q;
    word_high_d    = word_high_q;
    word_low_d     = word_low_q;
    window_end_d   = window_end_q;
    write_word_d   = write_word_q;
    push_done_d    = 1'b0;
    push_err_d     = push_err_q;
    commit         = 1'b0;

    unique case (push_state_q)
      PUSH_IDLE: begin
        if (push_start_i) begin
          if (32'(count_o) == QueueDepth) begin
            push_done_d = 1'b1;
            push_err_d  = ERR_QUEUE_FULL;
          end else begin
            push_state_d = PUSH_FIELDS;
          end
        end
      end

      PUSH_FIELDS: begin
        field_bad_d  = field_bad;
        tiled_d      = tiled;
        top_point_d  = tiled ? {1'b0, stage_i.freq_count} : {1'b0, stage_i.freq_count} - 1'b1;
        window_len_d = WindowLenW'(stage_i.seg_count) * WindowLenW'(stage_i.seg_len);
        push_state_d = PUSH_PRODUCT;
      end

      PUSH_PRODUCT: begin
        if (field_bad_q) begin
          push_done_d  = 1'b1;
          push_err_d   = ERR_FIELD;
          push_state_d = PUSH_IDLE;
        end else begin
          for (int unsigned i = 0; i < StepBytes - 1; i++) begin
            byte_product_d[i] = top_point_q * stage_i.code_step[i*StepByteW+:StepByteW];
          end
          top_product_d = $signed({1'b0, top_point_q}) *
              $signed(stage_i.code_step[(StepBytes-1)*StepByteW+:StepByteW]);
          span_d = WindowEndW'(window_len_q) * WindowEndW'(stage_i.repeats);
          push_state_d = PUSH_SUM;
        end
      end

      // Word bounds in halves
      PUSH_SUM: begin
        sum_low_d = HalfSumW'(stage_i.code_start[HalfW-1:0]) + HalfSumW'(byte_product_q[0]) +
                    (HalfSumW'(byte_product_q[1]) << StepByteW);
        sum_high_d = $signed(HalfSumW'(stage_i.code_start[31:HalfW]) + HalfSumW'(byte_product_q[2]))
            + (HalfSumW'(top_product_q) <<< StepByteW);
        back_low_d = $signed({1'b0, stage_i.code_start[HalfW-1:0]}) -
            $signed({1'b0, step_back[HalfW-1:0]});
        back_high_d = $signed({2'b0, stage_i.code_start[31:HalfW]}) -
            (HalfW + 2)'($signed(step_back[31:HalfW]));
        push_state_d = PUSH_WORDS;
      end

      PUSH_WORDS: begin
        word_high_d  = (42'(sum_high_q) <<< HalfW) + 42'($signed({1'b0, sum_low_q}));
        word_low_d   = (42'(back_high_q) <<< HalfW) + 42'(back_low_q);
        window_end_d = span_q + WindowEndW'(stage_i.window_offset);
        push_state_d = PUSH_LIMIT;
      end

      PUSH_LIMIT: begin
        if (word_bad) begin
          push_done_d  = 1'b1;
          push_err_d   = ERR_CODE_STEP;
          push_state_d = PUSH_IDLE;
        end else if (!load_active_q && !load_i) begin
          write_word_d = '0;
          push_state_d = PUSH_WRITE;
        end
      end

      PUSH_WRITE: begin
        write_word_d = write_word_q + 1'b1;
        if (write_word_q == WordSelW'(EntryWords - 1)) begin
          commit       = 1'b1;
          push_done_d  = 1'b1;
          push_err_d   = ERR_NONE;
          push_state_d = PUSH_IDLE;
        end
      end

      default: push_state_d = PUSH_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_state_q <= PUSH_IDLE;
      push_done_q  <= 1'b0;
      push_err_q   <= ERR_NONE;
      write_word_q <= '0;
    end else begin
      push_state_q <= push_state_d;
      push_done_q  <= push_done_d;
      push_err_q   <= push_err_d;
      write_word_q <= write_word_d;
    end
  end

  always_ff @(posedge clk_i) begin
    field_bad_q    <= field_bad_d;
    tiled_q        <= tiled_d;
    top_point_q    <= top_point_d;
    window_len_q   <= window_len_d;
    byte_product_q <= byte_product_d;
    top_product_q  <= top_product_d;
    sum_low_q      <= sum_low_d;
    sum_high_q     <= sum_high_d;
    back_low_q     <= back_low_d;
    back_high_q    <= back_high_d;
    span_q         <= span_d;
    word_high_q    <= word_high_d;
    word_low_q     <= word_low_d;
    window_end_q   <= window_end_d;
  end

  assign push_done_o = push_done_q;
  assign push_err_o  = push_err_q;

  // Entry pointers and per-entry code source
  logic [PtrW-1:0] wr_ptr_d, wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_d, rd_ptr_q;
  logic [3:0] count_d, count_q;
  logic [QueueDepth-1:0] held_d, held_q;
  code_src_e src_d[QueueDepth];
  code_src_e src_q[QueueDepth];
  logic [QueueDepth-1:0] mem_entry;

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    held_d   = held_q;
    src_d    = src_q;
    count_d  = count_q;

    if (commit) begin
      wr_ptr_d         = wr_ptr_q + 1'b1;
      held_d[wr_ptr_q] = 1'b1;
      src_d[wr_ptr_q]  = stage_i.code_src;
    end
    if (load_i) begin
      rd_ptr_d         = rd_ptr_q + 1'b1;
      held_d[rd_ptr_q] = 1'b0;
    end
    count_d = count_q + 4'(commit) - 4'(load_i);

    if (flush_i) begin
      rd_ptr_d = wr_ptr_d;
      held_d   = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      held_q   <= '0;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        src_q[i] <= CODE_LFSR;
      end
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
      held_q   <= held_d;
      src_q    <= src_d;
    end
  end

  for (genvar i = 0; i < QueueDepth; i++) begin : g_mem_entry
    assign mem_entry[i] = held_q[i] && (src_q[i] == CODE_MEMORY);
  end

  assign count_o    = count_q;
  assign flushed_o  = count_q - 4'(load_i);
  assign head_src_o = src_q[rd_ptr_q];
  assign mem_used_o = |mem_entry;

  // Load of the head into the descriptor register
  logic load_active_d;
  logic [PtrW-1:0] load_ptr_d, load_ptr_q;
  logic [WordSelW-1:0] load_word_d, load_word_q;
  logic capture_d, capture_q;
  logic [WordSelW-1:0] capture_word_d, capture_word_q;
  logic load_done_d, load_done_q;

  always_comb begin
    load_active_d  = load_active_q;
    load_ptr_d     = load_ptr_q;
    load_word_d    = load_word_q;
    capture_d      = 1'b0;
    capture_word_d = load_word_q;
    load_done_d    = capture_q && (capture_word_q == WordSelW'(EntryWords - 1));

    if (load_active_q) begin
      capture_d   = 1'b1;
      load_word_d = load_word_q + 1'b1;
      if (load_word_q == WordSelW'(EntryWords - 1)) begin
        load_active_d = 1'b0;
      end
    end
    if (load_i) begin
      load_active_d = 1'b1;
      load_ptr_d    = rd_ptr_q;
      load_word_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q  <= 1'b0;
      load_ptr_q     <= '0;
      load_word_q    <= '0;
      capture_q      <= 1'b0;
      capture_word_q <= '0;
      load_done_q    <= 1'b0;
    end else begin
      load_active_q  <= load_active_d;
      load_ptr_q     <= load_ptr_d;
      load_word_q    <= load_word_d;
      capture_q      <= capture_d;
      capture_word_q <= capture_word_d;
      load_done_q    <= load_done_d;
    end
  end

  // A new load waits for the whole pipeline of the last one, which an abort
  // may have left behind.
  assign load_busy_o  = load_active_q || capture_q || load_done_q;
  assign load_ready_o = (push_state_q != PUSH_WRITE) && !load_busy_o;
  assign load_done_o  = load_done_q;

  // Queue RAM
  entry_t                             stage_entry;
  logic                               ram_req;
  logic                               ram_we;
  logic   [  RamAddrW-1:0]            ram_addr;
  logic   [     WordW-1:0]            ram_wdata;
  logic   [     WordW-1:0]            ram_rdata;
  logic   [EntryWords-1:0][WordW-1:0] stage_words;
  logic   [EntryWords-1:0][WordW-1:0] job_words_q;
  entry_t                             job_entry;

  assign stage_entry = '{
          pad: '0,
          window_end: window_end_q,
          window_len: window_len_q,
          desc: stage_i
      };
  assign stage_words = stage_entry;

  assign ram_we = (push_state_q == PUSH_WRITE);
  assign ram_req = ram_we || load_active_q;
  assign ram_addr = ram_we ? {wr_ptr_q, write_word_q} : {load_ptr_q, load_word_q};
  assign ram_wdata = stage_words[write_word_q];

  mrj_ram_sp_mask #(
      .Words(QueueDepth * EntryWords),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .bmask_i({WordW{1'b1}}),
      .rdata_o(ram_rdata)
  );

  // Read data goes straight into the word register. The register is reset
  // because every unit sees job_o, also before the first job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_words_q <= '0;
    end else if (capture_q) begin
      job_words_q[capture_word_q] <= ram_rdata;
    end
  end

  logic unused_pad;

  assign job_entry    = job_words_q;
  assign unused_pad   = ^job_entry.pad;
  assign job_o        = job_entry.desc;
  assign window_len_o = job_entry.window_len;
  assign window_end_o = job_entry.window_end;

  `MRJ_ASSERT(CountInRange, 32'(count_q) <= QueueDepth)
  `MRJ_ASSERT(LoadOnlyWhenReady, load_i |-> load_ready_o && count_q != '0)
  `MRJ_ASSERT(NoFlushDuringPush, flush_i |-> push_state_q == PUSH_IDLE)
  `MRJ_ASSERT(PushOnlyWhenIdle, push_start_i |-> push_state_q == PUSH_IDLE)
  `MRJ_ASSERT(PortNotShared, !(ram_we && load_active_q))
  `MRJ_ASSERT_KNOWN(PushDoneKnown, push_done_o)
  `MRJ_ASSERT_KNOWN(LoadDoneKnown, load_done_o)
  `MRJ_STATIC_ASSERT(StepBytesCover, StepBytes * StepByteW == $bits(stage_i.code_step))
  `MRJ_STATIC_ASSERT(EntryFits, $bits(job_desc_t) + WindowEndW + WindowLenW <= EntryW)

endmodule
