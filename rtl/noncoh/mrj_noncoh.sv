// Noncoherent stage: power of every FFT output, accumulation over the passes of a
// block in the noncoherent RAM, peak list, noise floor and the job's decision.
// The two cells of a RAM word are taken as a pair, and the word is read two cycles
// and written five cycles after its second cell, so reads and writes alternate.
// After the last pass of a block the input stalls while the peak list settles and,
// when the block holds the new first peak, the window around it is read back.
// The result's saturated flag takes the power and sum clamps counted here and
// the sticky clamp flags of the coherent requantizer and the FFT.

`include "mrj_assert.svh"

module mrj_noncoh
  import mrj_pkg::*;
  import mrj_noncoh_pkg::*;
(
    input  logic       clk_i,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the reset in the assertions' disable condition as a synchronous use.
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The descriptor is shared by every unit, and this one reads few of its fields.
    input  job_desc_t  job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       job_start_i,
    input  logic       abort_i,
    input  logic       blk_valid_i,
    output logic       blk_ready_o,
    input  blk_cmd_t   blk_i,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  fft_out_t   in_i,
    output logic       res_valid_o,
    input  logic       res_ready_i,
    output nc_result_t res_o,
    input  logic       coh_sat_i,
    input  logic       fft_sat_i,
    output logic       idle_o
);

  localparam int unsigned WordSelW = FftPosW - 1;
  localparam int unsigned SumW = 48;
  localparam int unsigned CountW = 32;
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned SumLowW = 24;

  typedef enum logic [2:0] {
    StRun,
    StDrain,
    StScan,
    StScanWait,
    StBlockEnd,
    StDecide,
    StResult
  } state_e;

  typedef struct packed {
    logic                first_pass;
    logic                last_pass;
    logic [BranchW-1:0]  branch;
    logic [WordSelW-1:0] word;
  } word_tag_t;

  state_e               state_q;
  state_e               state_d;

  // Job constants
  logic   [  FftPosW:0] points;
  logic   [  FftPosW:0] points_q;
  logic   [FftPosW-1:0] point_mask_q;
  logic                 tiled_q;
  logic   [FftPosW-1:0] half_step_q;
  logic   [  FftPosW:0] upper_start_q;
  logic   [   PhaseW:0] code_span_q;

  assign points = (FftPosW + 1)'(fft_points(job_i.fft_size));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      points_q      <= '0;
      point_mask_q  <= '0;
      tiled_q       <= 1'b0;
      half_step_q   <= '0;
      upper_start_q <= '0;
      code_span_q   <= '0;
    end else begin
      points_q      <= points;
      point_mask_q  <= FftPosW'(points - 1'b1);
      tiled_q       <= job_i.freq_step_bins == points;
      half_step_q   <= FftPosW'(job_i.freq_step_bins >> 1);
      upper_start_q <= points - (FftPosW + 1)'(job_i.freq_step_bins >> 1);
      code_span_q   <= {1'b0, job_i.code_len, 1'b0};
    end
  end

  // Block commands
  blk_cmd_t [CmdDepth-1:0] cmd_q;
  logic                    cmd_write_q;
  logic                    cmd_read_q;
  logic     [         1:0] cmd_count_q;
  logic                    cmd_push;
  logic                    cmd_pop;
  blk_cmd_t                cmd_head;

  assign blk_ready_o = cmd_count_q != 2'd2;
  assign cmd_push    = blk_valid_i && blk_ready_o;
  assign cmd_head    = cmd_q[cmd_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_write_q <= 1'b0;
      cmd_read_q  <= 1'b0;
      cmd_count_q <= '0;
    end else if (abort_i) begin
      cmd_write_q <= 1'b0;
      cmd_read_q  <= 1'b0;
      cmd_count_q <= '0;
    end else begin
      if (cmd_push) begin
        cmd_write_q <= !cmd_write_q;
      end
      if (cmd_pop) begin
        cmd_read_q <= !cmd_read_q;
      end
      cmd_count_q <= cmd_count_q + {1'b0, cmd_push} - {1'b0, cmd_pop};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_push) begin
      cmd_q[cmd_write_q] <= blk_i;
    end
  end

  // Input pairs
  logic                           odd_next_q;
  logic        [             2:0] odd_history_q;
  logic                           in_fire;
  logic                           odd_fire;
  logic signed [        FftW-1:0] even_re_q;
  logic signed [        FftW-1:0] even_im_q;
  logic        [     FftPosW-1:0] even_pos_q;
  logic        [     BranchW-1:0] even_branch_q;
  logic        [     FftExpW-1:0] even_exp_q;
  logic                           blk_last_block_q;
  logic                           blk_guard_low_q;
  logic                           blk_guard_high_q;
  logic        [      PointW-1:0] blk_point_q;
  logic        [      PhaseW-1:0] blk_group_phase_q;
  logic        [BranchCountW-1:0] blk_valid_branches_q;

  // An odd cell three cycles after the last one would read the RAM in the cycle
  // that the earlier word is written, so it waits one cycle.
  assign in_ready_o = (state_q == StRun) && (cmd_count_q != '0) &&
      !(odd_next_q && odd_history_q[2]);
  assign in_fire = in_valid_i && in_ready_o;
  assign odd_fire = in_fire && odd_next_q;
  assign cmd_pop = odd_fire && in_i.pass_last && in_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_next_q           <= 1'b0;
      odd_history_q        <= '0;
      blk_last_block_q     <= 1'b0;
      blk_guard_low_q      <= 1'b0;
      blk_guard_high_q     <= 1'b0;
      blk_point_q          <= '0;
      blk_group_phase_q    <= '0;
      blk_valid_branches_q <= '0;
    end else if (abort_i) begin
      odd_next_q    <= 1'b0;
      odd_history_q <= '0;
    end else begin
      if (in_fire) begin
        odd_next_q <= !odd_next_q;
      end
      odd_history_q <= {odd_history_q[1:0], odd_fire};
      if (odd_fire) begin
        blk_last_block_q     <= cmd_head.last_block;
        blk_guard_low_q      <= cmd_head.guard_low;
        blk_guard_high_q     <= cmd_head.guard_high;
        blk_point_q          <= cmd_head.point;
        blk_group_phase_q    <= cmd_head.group_phase;
        blk_valid_branches_q <= cmd_head.valid_branches;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && !odd_next_q) begin
      even_re_q     <= in_i.re;
      even_im_q     <= in_i.im;
      even_pos_q    <= in_i.pos;
      even_branch_q <= in_i.branch;
      even_exp_q    <= in_i.exp;
    end
  end

  // Power of the word
  logic                    power_valid;
  logic                    power_busy;
  word_tag_t               power_tag;
  logic        [CellW-1:0] power       [2];
  logic        [      1:0] power_clamp;
  logic                    early_valid;
  word_tag_t               early_tag;
  word_tag_t               in_tag;
  logic signed [ FftW-1:0] pair_re     [2];
  logic signed [ FftW-1:0] pair_im     [2];

  always_comb begin
    in_tag.first_pass = cmd_head.first_pass;
    in_tag.last_pass  = cmd_head.last_pass;
    in_tag.branch     = in_i.branch;
    in_tag.word       = in_i.pos[FftPosW-1:1];
    pair_re[0]        = even_re_q;
    pair_im[0]        = even_im_q;
    pair_re[1]        = in_i.re;
    pair_im[1]        = in_i.im;
  end

  mrj_noncoh_power #(
      .tag_t(word_tag_t)
  ) u_power (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (abort_i),
      .nc_shift_i   (job_i.nc_shift),
      .valid_i      (odd_fire),
      .tag_i        (in_tag),
      .re_i         (pair_re),
      .im_i         (pair_im),
      .exp_i        (in_i.exp),
      .early_valid_o(early_valid),
      .early_tag_o  (early_tag),
      .valid_o      (power_valid),
      .tag_o        (power_tag),
      .power_o      (power),
      .clamp_o      (power_clamp),
      .busy_o       (power_busy)
  );

  // RAM ports
  logic                ram_req;
  logic                ram_we;
  logic [ NcAddrW-1:0] ram_addr;
  logic [ 2*CellW-1:0] ram_rdata;
  logic [ 2*CellW-1:0] read_q;

  logic                edge_req;
  logic                edge_we;
  logic [ BranchW-1:0] edge_addr;
  logic [   CellW-1:0] edge_rdata;
  logic [   CellW-1:0] edge_read_q;

  logic                word_read;
  logic                edge_read;
  logic                edge_rule;
  logic                scan_read;
  logic [ NcAddrW-1:0] scan_addr;

  // Stage 5: accumulated word, written to the RAM
  logic                s5_valid_q;
  logic                s5_written_q;
  logic                forward;
  logic [    PhaseW:0] phase_sum;
  logic [  PhaseW-1:0] phase_wrap;
  logic                s5_last_q;
  logic [ BranchW-1:0] s5_branch_q;
  logic [WordSelW-1:0] s5_word_q;
  logic [   CellW-1:0] s5_value_q   [2];
  logic [   CellW-1:0] s5_own_q;
  logic [  PhaseW-1:0] s5_phase_q;

  logic [     CellW:0] total        [2];
  logic [   CellW-1:0] old_value    [2];
  logic [   CellW-1:0] new_value    [2];
  logic [         1:0] sum_clamp;
  logic                resolve;

  // Cells of column -N/2 are found at output position 1, so in word 0
  assign edge_rule = tiled_q && !blk_guard_low_q;
  assign word_read = early_valid && !early_tag.first_pass;
  assign edge_read = early_valid && early_tag.last_pass && edge_rule && early_tag.word == '0;
  assign resolve   = power_tag.last_pass && edge_rule && power_tag.word == '0;

  // The RAM was read two cycles ago, before a word written in the last cycle reached
  // it, so that word is taken from stage 5 instead.
  assign forward   = s5_written_q && s5_branch_q == power_tag.branch && s5_word_q == power_tag.word;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      if (power_tag.first_pass) begin
        old_value[h] = '0;
      end else if (forward) begin
        old_value[h] = s5_value_q[h];
      end else begin
        old_value[h] = read_q[h*CellW+:CellW];
      end
      total[h]     = {1'b0, old_value[h]} + {1'b0, power[h]};
      sum_clamp[h] = total[h][CellW];
      new_value[h] = total[h][CellW] ? '1 : total[h][CellW-1:0];
    end
    phase_sum  = {1'b0, blk_group_phase_q} + (PhaseW + 1)'(power_tag.branch);
    phase_wrap = phase_sum[PhaseW-1:0] - code_span_q[PhaseW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q   <= 1'b0;
      s5_written_q <= 1'b0;
    end else begin
      s5_valid_q   <= power_valid && !abort_i;
      s5_written_q <= s5_valid_q && !abort_i;
    end
  end

  // RAM outputs are registered every cycle and used in the cycle after, so no logic
  // sits between a macro output and its flop.
  always_ff @(posedge clk_i) begin
    read_q      <= ram_rdata;
    edge_read_q <= edge_rdata;
    if (power_valid) begin
      s5_last_q     <= power_tag.last_pass;
      s5_branch_q   <= power_tag.branch;
      s5_word_q     <= power_tag.word;
      s5_phase_q    <= (phase_sum >= code_span_q) ? phase_wrap : phase_sum[PhaseW-1:0];
      s5_own_q      <= new_value[1];
      s5_value_q[0] <= new_value[0];
      s5_value_q[1] <= (resolve && edge_read_q < new_value[1]) ? edge_read_q : new_value[1];
    end
  end

  assign ram_req = word_read || scan_read || s5_valid_q;
  assign ram_we = s5_valid_q;
  assign ram_addr  = s5_valid_q ? {s5_branch_q, s5_word_q} :
      (scan_read ? scan_addr : {early_tag.branch, early_tag.word});

  assign edge_req = edge_read || edge_we;
  assign edge_we = s5_valid_q && s5_last_q && tiled_q && s5_word_q == '0;
  assign edge_addr = edge_we ? s5_branch_q : early_tag.branch;

  mrj_ram_sp #(
      .Words(NcWords),
      .Width(2 * CellW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i({s5_value_q[1], s5_value_q[0]}),
      .rdata_o(ram_rdata)
  );

  mrj_ram_sp #(
      .Words(NumBranches),
      .Width(CellW)
  ) u_edge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (edge_req),
      .we_i   (edge_we),
      .addr_i (edge_addr),
      .wdata_i(s5_own_q),
      .rdata_o(edge_rdata)
  );

  // Kept cells, the pair of a word one after the other
  peak_t               cell_q;
  logic  [BranchW-1:0] cell_branch_q;
  logic  [FftPosW-1:0] cell_wrapped_bin_q;
  logic  [FftPosW-1:0] point_offset_q;

  logic                cell_odd;
  logic  [FftPosW-1:0] cell_pos;
  logic  [FftPosW-1:0] cell_beta;
  peak_t               cell_d;

  always_comb begin
    cell_odd = s5_written_q;
    cell_pos = {s5_word_q, cell_odd};
    cell_beta = bit_reverse(cell_pos, job_i.fft_size);
    cell_d = '0;
    cell_d.valid = (s5_valid_q || s5_written_q) && s5_last_q &&
        (BranchCountW'(s5_branch_q) < blk_valid_branches_q) &&
        bin_kept(cell_beta, blk_guard_low_q, blk_guard_high_q, tiled_q, points_q, half_step_q,
                 upper_start_q);
    cell_d.value = s5_value_q[cell_odd];
    cell_d.point = blk_point_q;
    cell_d.bin   = ({1'b0, cell_beta} >= (points_q >> 1)) ? BinW'({1'b0, cell_beta} - points_q) :
        BinW'(cell_beta);
    cell_d.phase = s5_phase_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q             <= '0;
      cell_branch_q      <= '0;
      cell_wrapped_bin_q <= '0;
      point_offset_q     <= '0;
    end else begin
      cell_q             <= abort_i ? '0 : cell_d;
      cell_branch_q      <= s5_branch_q;
      cell_wrapped_bin_q <= (point_offset_q + cell_beta) & point_mask_q;
      point_offset_q     <= FftPosW'(blk_point_q * job_i.freq_step_bins);
    end
  end

  // Peak list
  peak_t [NumPeaks-1:0] peaks;
  logic                 top_fresh;
  logic  [ BranchW-1:0] top_branch;
  logic                 peaks_busy;
  logic                 list_clear;
  logic                 list_age;

  assign list_clear = job_start_i || abort_i;
  assign list_age   = state_q == StBlockEnd;

  mrj_noncoh_peaks u_peaks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (list_clear),
      .age_i             (list_age),
      .code_span_i       (code_span_q),
      .excl_phase_i      (job_i.excl_phase),
      .excl_bin_i        (job_i.excl_bin),
      .fft_points_i      (points_q),
      .cell_i            (cell_q),
      .cell_branch_i     (cell_branch_q),
      .cell_wrapped_bin_i(cell_wrapped_bin_q),
      .peaks_o           (peaks),
      .top_fresh_o       (top_fresh),
      .top_branch_o      (top_branch),
      .busy_o            (peaks_busy)
  );

  // Noise sums
  logic [  SumW-1:0] total_sum_q;
  logic [ SumLowW:0] total_low;
  logic              total_carry_q;
  logic [CountW-1:0] total_count_q;
  logic [  SumW-1:0] window_sum_q;
  logic [CountW-1:0] window_count_q;
  logic              saturated_q;

  assign total_low = {1'b0, total_sum_q[SumLowW-1:0]} + (SumLowW + 1)'(cell_q.value);

  // Window read
  logic              scan_load;
  logic              scan_last;
  logic              scan_busy;
  logic [  SumW-1:0] scan_sum;
  logic [CountW-1:0] scan_count;
  logic              pipe_empty;

  assign pipe_empty = !power_busy && !s5_valid_q && !s5_written_q && !peaks_busy;
  assign scan_load  = state_q == StDrain;
  assign scan_read  = state_q == StScan;

  mrj_noncoh_window #(
      .SumW  (SumW),
      .CountW(CountW)
  ) u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (abort_i),
      .load_i          (scan_load),
      .read_i          (scan_read),
      .peak_branch_i   (top_branch),
      .peak_index_i    (peaks[0].bin[FftPosW-1:0]),
      .excl_phase_i    (job_i.excl_phase),
      .excl_bin_i      (job_i.excl_bin),
      .fft_size_i      (job_i.fft_size),
      .points_i        (points_q),
      .point_mask_i    (point_mask_q),
      .valid_branches_i(blk_valid_branches_q),
      .guard_low_i     (blk_guard_low_q),
      .guard_high_i    (blk_guard_high_q),
      .tiled_i         (tiled_q),
      .half_step_i     (half_step_q),
      .upper_start_i   (upper_start_q),
      .read_data_i     (read_q),
      .addr_o          (scan_addr),
      .last_o          (scan_last),
      .busy_o          (scan_busy),
      .sum_o           (scan_sum),
      .count_o         (scan_count)
  );

  // Noise mean and decision
  logic                    decide_start;
  logic                    decide_done;
  logic       [NoiseW-1:0] noise;
  logic                    detected;
  nc_result_t              result_q;

  assign decide_start = state_q == StBlockEnd && blk_last_block_q;

  mrj_noncoh_decide #(
      .SumW  (SumW),
      .CountW(CountW)
  ) u_decide (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (abort_i),
      .start_i       (decide_start),
      .total_sum_i   (total_sum_q),
      .total_count_i (total_count_q),
      .window_sum_i  (window_sum_q),
      .window_count_i(window_count_q),
      .first_valid_i (peaks[0].valid),
      .first_value_i (peaks[0].value),
      .second_value_i(peaks[1].valid ? peaks[1].value : '0),
      .thresh_pn_i   (job_i.thresh_pn),
      .thresh_12_i   (job_i.thresh_12),
      .done_o        (decide_done),
      .noise_o       (noise),
      .detected_o    (detected)
  );

  // Job state
  always_comb begin
    state_d = state_q;
    case (state_q)
      StRun: begin
        if (cmd_pop && cmd_head.last_pass) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (pipe_empty) begin
          state_d = top_fresh ? StScan : StBlockEnd;
        end
      end
      StScan: begin
        if (scan_last) begin
          state_d = StScanWait;
        end
      end
      StScanWait: begin
        if (!scan_busy) begin
          state_d = StBlockEnd;
        end
      end
      StBlockEnd: begin
        state_d = blk_last_block_q ? StDecide : StRun;
      end
      StDecide: begin
        if (decide_done) begin
          state_d = StResult;
        end
      end
      StResult: begin
        if (res_ready_i) begin
          state_d = StRun;
        end
      end
      default: state_d = StRun;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StRun;
      total_sum_q    <= '0;
      total_carry_q  <= 1'b0;
      total_count_q  <= '0;
      window_sum_q   <= '0;
      window_count_q <= '0;
      saturated_q    <= 1'b0;
      result_q       <= '0;
    end else if (abort_i) begin
      state_q <= StRun;
    end else begin
      state_q <= state_d;
      if (job_start_i) begin
        total_sum_q    <= '0;
        total_carry_q  <= 1'b0;
        total_count_q  <= '0;
        window_sum_q   <= '0;
        window_count_q <= '0;
        saturated_q    <= 1'b0;
      end else begin
        // The carry out of the low part reaches the high part a cycle later
        total_carry_q <= cell_q.valid && total_low[SumLowW];
        if (cell_q.valid) begin
          total_sum_q[SumLowW-1:0] <= total_low[SumLowW-1:0];
          total_count_q            <= total_count_q + 1'b1;
        end
        if (total_carry_q) begin
          total_sum_q[SumW-1:SumLowW] <= total_sum_q[SumW-1:SumLowW] + 1'b1;
        end
        if (state_q == StScanWait && state_d == StBlockEnd) begin
          window_sum_q   <= scan_sum;
          window_count_q <= scan_count;
        end
        if (power_valid && (|power_clamp || |sum_clamp)) begin
          saturated_q <= 1'b1;
        end
      end
      if (decide_done) begin
        result_q.peaks     <= peaks;
        result_q.noise     <= noise;
        result_q.detected  <= detected;
        // Every point has left corr and the FFT, whose flags are set a cycle
        // after a clamp, long before the divider is done.
        result_q.saturated <= saturated_q || coh_sat_i || fft_sat_i;
      end
    end
  end

  assign res_valid_o = state_q == StResult;
  assign res_o       = result_q;
  assign idle_o      = state_q == StRun && cmd_count_q == '0 && !odd_next_q && pipe_empty;

  // Handshakes and pipeline rules
  logic pair_in_word;

  assign pair_in_word = in_i.branch == even_branch_q && in_i.exp == even_exp_q &&
      in_i.pos == (even_pos_q | FftPosW'(1));

  `MRJ_ASSERT_KNOWN(BlkValidKnown, blk_valid_i)
  `MRJ_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `MRJ_ASSERT_KNOWN(ResValidKnown, res_valid_o)
  `MRJ_ASSERT_KNOWN(IdleKnown, idle_o)
  `MRJ_ASSERT_KNOWN(SatKnown, {coh_sat_i, fft_sat_i})
  `MRJ_ASSERT_KNOWN(ResultKnown, res_valid_o ? res_o : '0)
  // The senders drop their streams on abort
  // The sequencer flushes its block FIFO in the cycle it takes an abort, and
  // abort_i arrives one cycle later, so a held command may drop with abort_i.
  `MRJ_ASSERT(BlkStable,
              blk_valid_i && !blk_ready_o && !abort_i |=> abort_i || blk_valid_i && $stable(blk_i))
  `MRJ_ASSERT(InStable, in_valid_i && !in_ready_o && !abort_i |=> in_valid_i && $stable(in_i))
  `MRJ_ASSERT(ResultStable, res_valid_o && !res_ready_i && !abort_i |=> res_valid_o && $stable
                            (res_o))
  `MRJ_ASSERT(FrameEnd, in_fire && in_i.last |-> {1'b0, in_i.pos} == points_q - 1'b1)
  `MRJ_ASSERT(EvenCellFirst, in_fire && !odd_next_q |-> !in_i.pos[0] && !in_i.last)
  `MRJ_ASSERT(PairInOneWord, in_fire && odd_next_q |-> pair_in_word)
  `MRJ_ASSERT(PosInFrame, in_fire |-> {1'b0, in_i.pos} < points_q)
  `MRJ_ASSERT(NoReadOnWrite, s5_valid_q |-> !word_read && !scan_read)
  `MRJ_ASSERT(NoEdgeReadOnWrite, edge_we |-> !edge_read)
  `MRJ_ASSERT(ScanOnlyWhenEmpty, scan_read |-> pipe_empty)
  `MRJ_ASSERT(CommandCount, cmd_count_q <= 2'd2)
  `MRJ_ASSERT(NoPopWhenEmpty, cmd_pop |-> cmd_count_q != '0)
  `MRJ_ASSERT(ResultIdleAfterAbort, abort_i |=> !res_valid_o)
  `MRJ_ASSERT(TotalSettled, decide_start |-> !cell_q.valid && !total_carry_q)
  `MRJ_COVER(ForwardTaken, power_valid && forward && !power_tag.first_pass)
  `MRJ_COVER(OddCellHeld, in_valid_i && odd_next_q && odd_history_q[2])
  `MRJ_COVER(WindowScanned, state_q == StScanWait && state_d == StBlockEnd)

endmodule
