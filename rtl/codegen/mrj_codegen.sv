// The code generator runs the LFSR pair, the Weil code from the residue table or the
// memory code, applies the BOC(1,1) sub-carrier and feeds the quarter-chip shift line
// whose even stages are the branch replicas. A seek walks the code from its start to
// the group's first chip at one chip a clock and we save the generator state there.
// Each first window restores that state and prefills the line, three quarters a clock.

`include "mrj_assert.svh"

module mrj_codegen
  import mrj_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  job_desc_t                   job_i,
    input  logic                        job_start_i,
    input  logic                        abort_i,
    output logic                        pass_ready_o,
    input  logic                        pass_valid_i,
    input  pass_cmd_t                   pass_i,
    output logic                        line_ready_o,
    input  logic      [      StepW-1:0] step_i,
    output logic      [NumBranches-1:0] replica_o,
    input  logic                        mem_req_valid_i,
    output logic                        mem_req_ready_o,
    input  mem_req_t                    mem_req_i,
    output logic                        mem_rsp_valid_o,
    output logic      [           31:0] mem_rsp_rdata_o,
    output logic      [      ChipW-1:0] table_prime_o,
    output logic                        table_valid_o,
    output logic                        table_building_o,
    output logic                        idle_o
);

  localparam int unsigned ResidueAddrW = $clog2(ResidueEntries / 16);
  localparam int unsigned MemCodeAddrW = $clog2(MemCodeChips / 16);
  localparam int unsigned FillW = $clog2(LineStages + 1);
  localparam int unsigned InsertChips = 7;
  // Padded to eight chips so that the 3-bit index never passes its end
  localparam logic [7:0] InsertPattern = {1'b0, 7'b0010110};

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_SETUP,
    STATE_SEEK,
    STATE_RESTORE,
    STATE_FILL
  } state_e;

  typedef struct packed {
    logic [ChipW-1:0] index;
    logic [ChipW-1:0] index_a;
    logic [ChipW-1:0] index_b;
    logic [ChipW-1:0] remain;
    logic             in_insert;
    logic [ChipW-1:0] lfsr_a_state;
    logic [ChipW-1:0] lfsr_a_count;
    logic [ChipW-1:0] lfsr_b_state;
    logic [ChipW-1:0] lfsr_b_count;
  } source_state_t;

  state_e state_d, state_q;
  logic setup_step_d, setup_step_q;
  logic line_ready_d, line_ready_q;
  logic run_d, run_q;
  logic [ChipW-1:0] target_d, target_q;
  logic [1:0] start_quarter_d, start_quarter_q;
  subcarrier_e subcarrier_d, subcarrier_q;
  logic [FillW-1:0] fill_left_d, fill_left_q;

  // Per-job constants
  logic [ChipW-1:0] start_a_d, start_a_q;
  logic [ChipW-1:0] start_b_d, start_b_q;
  logic [ChipW-1:0] limit_d, limit_q;
  logic [ChipW-1:0] period_d, period_q;
  logic insert_on_d, insert_on_q;
  logic [ChipW-1:0] insert_first_d, insert_first_q;
  logic [ChipW-1:0] insert_last_d, insert_last_q;

  // Generator position
  logic [ChipW-1:0] index_d, index_q;
  logic [ChipW-1:0] index_a_d, index_a_q;
  logic [ChipW-1:0] index_b_d, index_b_q;
  logic [ChipW-1:0] remain_d, remain_q;
  logic in_insert_d, in_insert_q;
  source_state_t saved_q;
  source_state_t live;

  logic is_weil;
  logic is_memory;
  logic pos_mod_busy;
  logic index_mod_busy;
  logic [ChipW-1:0] pos_mod;
  logic [ChipW-1:0] index_mod;
  logic [ChipW:0] pos_plus_prime;
  logic [ChipW:0] insert_end;
  logic [ChipW:0] start_b_sum;
  logic [ChipW+1:0] start_b_wrapped;

  logic source_start;
  logic source_advance;
  logic source_restore;
  logic source_save;
  logic code_wrap;
  logic insert_at_start;
  logic insert_chip;
  logic [2:0] insert_index;
  logic lfsr_a_chip;
  logic lfsr_b_chip;
  logic [ChipW-1:0] lfsr_a_state;
  logic [ChipW-1:0] lfsr_a_count;
  logic [ChipW-1:0] lfsr_b_state;
  logic [ChipW-1:0] lfsr_b_count;
  logic chip;
  logic chip_valid;
  logic chip_take;
  logic feed_full;
  logic line_flush;
  logic [StepW-1:0] line_shift;
  logic [StepW-1:0] fill_shift;

  logic stream_a_req;
  logic stream_b_req;
  logic [ResidueAddrW-1:0] stream_a_addr;
  logic [ResidueAddrW-1:0] stream_b_addr;
  logic stream_a_gnt;
  logic stream_b_gnt;
  logic [15:0] stream_a_rdata;
  logic stream_a_valid;
  logic stream_b_valid;
  logic stream_a_bit;
  logic stream_b_bit;
  logic stream_a_pop;
  logic stream_b_pop;
  logic [1:0] residue_gnt;
  logic memcode_gnt;
  logic [15:0] residue_rdata;
  logic [15:0] memcode_rdata;

  logic window_code_req;
  logic window_residue_req;
  logic window_write;
  logic [ResidueAddrW-1:0] window_addr;
  logic [15:0] window_wdata;
  logic residue_window_gnt;
  logic memcode_window_gnt;

  assign is_weil = job_i.code_src == CODE_WEIL;
  assign is_memory = job_i.code_src == CODE_MEMORY;

  // Start indices of the Weil streams
  assign pos_plus_prime = {1'b0, job_i.weil_pos} + {1'b0, job_i.weil_prime} - 1'b1;

  mrj_codegen_mod u_pos_mod (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (job_start_i),
      .abort_i  (abort_i),
      .value_i  (pos_plus_prime),
      .modulus_i(job_i.weil_prime),
      .busy_o   (pos_mod_busy),
      .result_o (pos_mod)
  );

  mrj_codegen_mod u_index_mod (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (job_start_i),
      .abort_i  (abort_i),
      .value_i  ({1'b0, job_i.weil_index}),
      .modulus_i(job_i.weil_prime),
      .busy_o   (index_mod_busy),
      .result_o (index_mod)
  );

  assign insert_end      = {1'b0, job_i.weil_pos} + (ChipW + 1)'(InsertChips - 2);
  assign start_b_sum     = {1'b0, start_a_q} + {1'b0, index_mod};
  assign start_b_wrapped = {1'b0, start_b_sum} - {2'b00, job_i.weil_prime};

  always_comb begin
    start_a_d      = start_a_q;
    start_b_d      = start_b_q;
    limit_d        = limit_q;
    period_d       = period_q;
    insert_on_d    = insert_on_q;
    insert_first_d = insert_first_q;
    insert_last_d  = insert_last_q;
    if (state_q == STATE_SETUP && !pos_mod_busy && !index_mod_busy) begin
      if (!setup_step_q) begin
        limit_d = is_weil ? job_i.weil_prime : job_i.code_len;
        insert_first_d = (job_i.weil_pos == '0) ? '0 : job_i.weil_pos - 1'b1;
        insert_last_d  = (insert_end < {1'b0, job_i.code_len}) ? insert_end[ChipW-1:0] :
                         job_i.code_len - 1'b1;
        insert_on_d = is_weil && (job_i.weil_mode == WEIL_INSERT);
        if (!is_weil) begin
          start_a_d = '0;
        end else if (job_i.weil_mode == WEIL_TRUNCATE) begin
          start_a_d = pos_mod;
        end else begin
          start_a_d = (job_i.weil_pos == '0) ? job_i.weil_prime - 1'b1 : '0;
        end
      end else begin
        start_b_d = start_b_wrapped[ChipW+1] ? start_b_sum[ChipW-1:0] : start_b_wrapped[ChipW-1:0];
        insert_on_d = insert_on_q && (insert_first_q <= insert_last_q);
        period_d = job_i.code_len;
        if (insert_on_q && (insert_first_q <= insert_last_q)) begin
          period_d = job_i.code_len - (insert_last_q - insert_first_q) - 1'b1;
        end
      end
    end
  end

  // Chip index and stream indices
  assign code_wrap = index_q == job_i.code_len - 1'b1;
  assign insert_at_start = insert_on_q && (insert_first_q == '0);
  assign insert_index = index_q[2:0] - job_i.weil_pos[2:0] + 3'd1;
  assign insert_chip = InsertPattern[insert_index];

  assign live = '{
          index: index_q,
          index_a: index_a_q,
          index_b: index_b_q,
          remain: remain_q,
          in_insert: in_insert_q,
          lfsr_a_state: lfsr_a_state,
          lfsr_a_count: lfsr_a_count,
          lfsr_b_state: lfsr_b_state,
          lfsr_b_count: lfsr_b_count
      };

  always_comb begin
    index_d = index_q;
    index_a_d = index_a_q;
    index_b_d = index_b_q;
    remain_d = remain_q;
    in_insert_d = in_insert_q;
    if (source_start) begin
      index_d = '0;
      index_a_d = start_a_q;
      index_b_d = start_b_q;
      remain_d = period_q;
      in_insert_d = insert_at_start;
    end else if (source_restore) begin
      index_d = saved_q.index;
      index_a_d = saved_q.index_a;
      index_b_d = saved_q.index_b;
      remain_d = saved_q.remain;
      in_insert_d = saved_q.in_insert;
    end else if (source_advance) begin
      index_d = code_wrap ? '0 : index_q + 1'b1;
      // The insertion flag is kept in a register, away from the chip take path
      if (code_wrap) begin
        in_insert_d = insert_at_start;
      end else if (in_insert_q) begin
        in_insert_d = index_q != insert_last_q;
      end else begin
        in_insert_d = insert_on_q && (index_q + 1'b1 == insert_first_q);
      end
      if (code_wrap) begin
        index_a_d = start_a_q;
        index_b_d = start_b_q;
        remain_d  = period_q;
      end else if (!in_insert_q) begin
        index_a_d = (index_a_q == limit_q - 1'b1) ? '0 : index_a_q + 1'b1;
        index_b_d = (index_b_q == limit_q - 1'b1) ? '0 : index_b_q + 1'b1;
        remain_d  = remain_q - 1'b1;
      end
    end
  end

  mrj_codegen_lfsr u_lfsr_a (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (job_i.lfsr_a),
      .start_i        (source_start),
      .advance_i      (source_advance),
      .wrap_i         (code_wrap),
      .restore_i      (source_restore),
      .restore_state_i(saved_q.lfsr_a_state),
      .restore_count_i(saved_q.lfsr_a_count),
      .state_o        (lfsr_a_state),
      .count_o        (lfsr_a_count),
      .chip_o         (lfsr_a_chip)
  );

  mrj_codegen_lfsr u_lfsr_b (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (job_i.lfsr_b),
      .start_i        (source_start),
      .advance_i      (source_advance),
      .wrap_i         (code_wrap),
      .restore_i      (source_restore),
      .restore_state_i(saved_q.lfsr_b_state),
      .restore_count_i(saved_q.lfsr_b_count),
      .state_o        (lfsr_b_state),
      .count_o        (lfsr_b_count),
      .chip_o         (lfsr_b_chip)
  );

  // Table streams, A alone for the memory code
  mrj_codegen_stream #(
      .AddrW(ResidueAddrW)
  ) u_stream_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .active_i (run_q && (is_weil || is_memory)),
      .restore_i(source_restore),
      .index_i  (saved_q.index_a),
      .remain_i (saved_q.remain),
      .limit_i  (limit_q),
      .start_i  (start_a_q),
      .period_i (period_q),
      .req_o    (stream_a_req),
      .addr_o   (stream_a_addr),
      .gnt_i    (stream_a_gnt),
      .rdata_i  (stream_a_rdata),
      .pop_i    (stream_a_pop),
      .valid_o  (stream_a_valid),
      .bit_o    (stream_a_bit)
  );

  mrj_codegen_stream #(
      .AddrW(ResidueAddrW)
  ) u_stream_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .active_i (run_q && is_weil),
      .restore_i(source_restore),
      .index_i  (saved_q.index_b),
      .remain_i (saved_q.remain),
      .limit_i  (limit_q),
      .start_i  (start_b_q),
      .period_i (period_q),
      .req_o    (stream_b_req),
      .addr_o   (stream_b_addr),
      .gnt_i    (stream_b_gnt),
      .rdata_i  (residue_rdata),
      .pop_i    (stream_b_pop),
      .valid_o  (stream_b_valid),
      .bit_o    (stream_b_bit)
  );

  assign stream_a_gnt   = is_memory ? memcode_gnt : residue_gnt[0];
  assign stream_b_gnt   = residue_gnt[1];
  assign stream_a_rdata = is_memory ? memcode_rdata : residue_rdata;

  // Chip of the current position
  always_comb begin
    unique case (job_i.code_src)
      CODE_WEIL: begin
        chip       = in_insert_q ? insert_chip : stream_a_bit ^ stream_b_bit;
        chip_valid = in_insert_q || (stream_a_valid && stream_b_valid);
      end
      CODE_MEMORY: begin
        chip       = stream_a_bit;
        chip_valid = stream_a_valid;
      end
      default: begin
        chip       = lfsr_a_chip ^ lfsr_b_chip;
        chip_valid = 1'b1;
      end
    endcase
  end

  assign stream_a_pop = chip_take && (is_memory || (is_weil && !in_insert_q));
  assign stream_b_pop = chip_take && is_weil && !in_insert_q;

  // Sequencer
  assign fill_shift = !feed_full ? '0 :
                      (fill_left_q >= FillW'(3)) ? StepW'(3) : StepW'(fill_left_q);

  always_comb begin
    state_d         = state_q;
    setup_step_d    = setup_step_q;
    line_ready_d    = line_ready_q;
    run_d           = run_q;
    target_d        = target_q;
    start_quarter_d = start_quarter_q;
    subcarrier_d    = subcarrier_q;
    fill_left_d     = fill_left_q;
    source_restore  = 1'b0;
    source_save     = 1'b0;
    source_advance  = 1'b0;
    line_flush      = 1'b0;
    unique case (state_q)
      STATE_IDLE: begin
        if (pass_valid_i) begin
          subcarrier_d    = pass_i.subcarrier;
          target_d        = pass_i.group_phase[PhaseW-1:1];
          start_quarter_d = {pass_i.group_phase[0], 1'b0};
          if (pass_i.seek) begin
            state_d      = STATE_SEEK;
            line_ready_d = 1'b0;
            run_d        = 1'b0;
          end else if (pass_i.first_window) begin
            state_d      = STATE_RESTORE;
            line_ready_d = 1'b0;
            run_d        = 1'b0;
          end
        end
      end
      STATE_SETUP: begin
        if (!pos_mod_busy && !index_mod_busy) begin
          setup_step_d = 1'b1;
          if (setup_step_q) begin
            state_d = STATE_IDLE;
          end
        end
      end
      STATE_SEEK: begin
        if (index_q == target_q) begin
          source_save = 1'b1;
          state_d     = STATE_RESTORE;
        end else begin
          source_advance = 1'b1;
        end
      end
      STATE_RESTORE: begin
        source_restore = 1'b1;
        line_flush     = 1'b1;
        run_d          = 1'b1;
        fill_left_d    = FillW'(LineStages);
        state_d        = STATE_FILL;
      end
      STATE_FILL: begin
        fill_left_d = fill_left_q - FillW'(fill_shift);
        if (fill_left_d == '0) begin
          state_d      = STATE_IDLE;
          line_ready_d = 1'b1;
        end
      end
      default: state_d = STATE_IDLE;
    endcase
    if (chip_take) begin
      source_advance = 1'b1;
    end
    if (job_start_i) begin
      state_d      = STATE_SETUP;
      setup_step_d = 1'b0;
      line_ready_d = 1'b0;
      run_d        = 1'b0;
    end
    if (abort_i) begin
      state_d      = STATE_IDLE;
      line_ready_d = 1'b0;
      run_d        = 1'b0;
    end
  end

  // Seek restarts from the code start as the command is taken
  assign source_start = (state_q == STATE_IDLE) && pass_valid_i && pass_i.seek;

  // Fields used by the other units
  logic unused_pass_fields;
  logic unused_job_fields;
  assign unused_pass_fields = ^{pass_i.carr_word, pass_i.code_word, pass_i.window_start};
  assign unused_job_fields  = ^job_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_q <= '0;
    end else if (source_save) begin
      saved_q <= live;
    end
  end

  // Shift line
  assign line_shift = line_ready_q ? step_i : (state_q == STATE_FILL) ? fill_shift : '0;

  mrj_codegen_line u_line (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (line_flush),
      .start_quarter_i(start_quarter_q),
      .subcarrier_i   (subcarrier_q),
      .chip_valid_i   (chip_valid && run_q && (state_q != STATE_SEEK)),
      .chip_i         (chip),
      .chip_take_o    (chip_take),
      .shift_i        (line_shift),
      .feed_full_o    (feed_full),
      .replica_o      (replica_o)
  );

  // Memories
  mrj_codegen_residue u_residue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weil_start_i (job_start_i && is_weil),
      .weil_prime_i (job_i.weil_prime),
      .abort_i      (abort_i),
      .stream_req_i ({stream_b_req, stream_a_req && is_weil}),
      .stream_addr_i({stream_b_addr, stream_a_addr}),
      .stream_gnt_o (residue_gnt),
      .window_req_i (window_residue_req),
      .window_addr_i(window_addr),
      .window_gnt_o (residue_window_gnt),
      .rdata_o      (residue_rdata),
      .table_prime_o(table_prime_o),
      .table_valid_o(table_valid_o),
      .building_o   (table_building_o)
  );

  mrj_codegen_memcode u_memcode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stream_req_i  (stream_a_req && is_memory),
      .stream_addr_i (stream_a_addr[MemCodeAddrW-1:0]),
      .stream_gnt_o  (memcode_gnt),
      .window_req_i  (window_code_req),
      .window_write_i(window_write),
      .window_addr_i (window_addr[MemCodeAddrW-1:0]),
      .window_wdata_i(window_wdata),
      .window_gnt_o  (memcode_window_gnt),
      .rdata_o       (memcode_rdata)
  );

  mrj_codegen_window u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mem_req_valid_i(mem_req_valid_i),
      .mem_req_ready_o(mem_req_ready_o),
      .mem_req_i      (mem_req_i),
      .mem_rsp_valid_o(mem_rsp_valid_o),
      .mem_rsp_rdata_o(mem_rsp_rdata_o),
      .code_req_o     (window_code_req),
      .residue_req_o  (window_residue_req),
      .write_o        (window_write),
      .addr_o         (window_addr),
      .wdata_o        (window_wdata),
      .gnt_i          (residue_window_gnt || memcode_window_gnt),
      .code_rdata_i   (memcode_rdata),
      .residue_rdata_i(residue_rdata)
  );

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= STATE_IDLE;
      setup_step_q    <= 1'b0;
      line_ready_q    <= 1'b0;
      run_q           <= 1'b0;
      target_q        <= '0;
      start_quarter_q <= '0;
      subcarrier_q    <= SUB_NONE;
      fill_left_q     <= '0;
      start_a_q       <= '0;
      start_b_q       <= '0;
      limit_q         <= '0;
      period_q        <= '0;
      insert_on_q     <= 1'b0;
      insert_first_q  <= '0;
      insert_last_q   <= '0;
      index_q         <= '0;
      index_a_q       <= '0;
      index_b_q       <= '0;
      remain_q        <= '0;
      in_insert_q     <= 1'b0;
    end else begin
      state_q         <= state_d;
      setup_step_q    <= setup_step_d;
      line_ready_q    <= line_ready_d;
      run_q           <= run_d;
      target_q        <= target_d;
      start_quarter_q <= start_quarter_d;
      subcarrier_q    <= subcarrier_d;
      fill_left_q     <= fill_left_d;
      start_a_q       <= start_a_d;
      start_b_q       <= start_b_d;
      limit_q         <= limit_d;
      period_q        <= period_d;
      insert_on_q     <= insert_on_d;
      insert_first_q  <= insert_first_d;
      insert_last_q   <= insert_last_d;
      index_q         <= index_d;
      index_a_q       <= index_a_d;
      index_b_q       <= index_b_d;
      remain_q        <= remain_d;
      in_insert_q     <= in_insert_d;
    end
  end

  assign pass_ready_o = (state_q == STATE_IDLE) && !table_building_o;
  assign line_ready_o = line_ready_q;
  assign idle_o       = (state_q == STATE_IDLE) && !table_building_o;

  `MRJ_ASSERT(
      InsertFlagMatchesIndex,
      (state_q == STATE_SEEK || run_q) && !job_start_i |-> in_insert_q == (insert_on_q && index_q >= insert_first_q && index_q <= insert_last_q))
  `MRJ_ASSERT(PassOnlyWhenReady, pass_valid_i |-> pass_ready_o)
  `MRJ_ASSERT(SeekWithFirstWindow, pass_valid_i && pass_i.seek |-> pass_i.first_window)
  `MRJ_ASSERT(SeekTargetInCode, state_q == STATE_SEEK |-> target_q < job_i.code_len)
  `MRJ_ASSERT(StepOnlyWhenReady, step_i != '0 |-> line_ready_q)
  `MRJ_ASSERT(FeedKeepsUp, line_ready_q && step_i != '0 |-> feed_full)
  // Between jobs the descriptor may change under a stale index, so the check
  // holds only while the generator works for a pass
  `MRJ_ASSERT(
      IndexInCode,
      run_q && !job_start_i && (state_q != STATE_IDLE || step_i != '0) |-> index_q < job_i.code_len)
  `MRJ_ASSERT(IdleAfterAbort, abort_i |=> ##[0:63] idle_o)
  `MRJ_ASSERT_KNOWN(ReplicaKnown, line_ready_q ? replica_o : '0)
  `MRJ_ASSERT_KNOWN(StateKnown, state_q)

  `MRJ_COVER(SeekEndsInInsertion, source_save && in_insert_q)
  `MRJ_COVER(RestoreOddPhase, source_restore && start_quarter_q[1])
  `MRJ_COVER(AbortDuringFill, abort_i && state_q == STATE_FILL)
  `MRJ_COVER(AbortDuringBuild, abort_i && table_building_o)

endmodule
