// Job bound of the sequencer: the first pass of a job fires within start_gap
// cycles of the load, each further pass within the gap of the kind of the pass
// before it, and the result comes within end_gap cycles of the last pass, given
// the bounds its neighbours keep. With Part 1 the proof shows instead that a
// job fires G passes with seek and, in each group, P' x H - 1 other first
// windows and P' x H x (R - 1) later windows, with Part 2 that the group phase
// stays below 2C, and with Part 3 that commands are held until taken. The
// neighbour bounds are free values below 8, fixed for the run, and the jobs
// have up to two groups, two points, two halves and two repeats at N = 16,
// tiled or not.

`include "mrj_formal.svh"

module mrj_formal_seq
  import mrj_pkg::*;
#(
    parameter  int unsigned LoadLimit  = 16,
    parameter  int unsigned Part       = 0,
    localparam int unsigned WindowLenW = 19,
    localparam int unsigned WindowEndW = 28,
    localparam int unsigned BoundW     = 3,
    localparam int unsigned GapW       = BoundW + 2,
    localparam int unsigned CountW     = 6,
    localparam int unsigned TimeW      = 6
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
    input cap_status_t                  cap_status_i,
    input logic                         result_full_i,
    input logic                         pass_ready_i,
    input logic                         rd_cmd_ready_i,
    input logic                         blk_ready_i,
    input logic                         res_valid_i,
    input nc_result_t                   res_i,
    input logic                         units_idle_i,
    input logic        [    BoundW-1:0] init_bound_i,
    input logic        [    BoundW-1:0] seek_bound_i,
    input logic        [    BoundW-1:0] first_bound_i,
    input logic        [    BoundW-1:0] next_bound_i,
    input logic        [    BoundW-1:0] rd_bound_i,
    input logic        [    BoundW-1:0] blk_bound_i,
    input logic        [    BoundW-1:0] res_bound_i
);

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
      .abort_cmd_i   (1'b0),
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

  logic loading;
  logic finished;
  logic fired_q;
  logic running;
  logic settled;
  logic fire;
  logic blk_take;
  logic last_fire;

  assign loading   = (u_seq.state_q == 3'd1);
  assign running   = (u_seq.state_q == 3'd4);
  assign settled   = job_running && !loading;
  assign fire      = pass_valid && pass_ready_i;
  assign blk_take  = blk_valid && blk_ready_i;
  assign last_fire = fire && u_seq.rd_next.last_of_job;
  assign finished  = result_write && result.status == STATUS_DONE;

  logic last_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_fired_q <= 1'b0;
    end else if (load) begin
      last_fired_q <= 1'b0;
    end else if (last_fire) begin
      last_fired_q <= 1'b1;
    end
  end

  // Load: done within LoadLimit cycles, busy no longer, descriptor steady
  logic [CountW-1:0] load_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_age_q <= '1;
    end else if (load) begin
      load_age_q <= '0;
    end else if (load_age_q != '1) begin
      load_age_q <= load_age_q + CountW'(1);
    end
  end

  job_desc_t job_q;
  logic      settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q     <= '0;
      settled_q <= 1'b0;
    end else begin
      job_q     <= job_i;
      settled_q <= settled;
    end
  end

  `MRJ_ASSUME(LoadDoneInTime, !rst_ni || !loading || 32'(load_age_q) < LoadLimit - 1 || load_done_i)
  `MRJ_ASSUME(LoadDoneOnlyInLoad, !rst_ni || loading || !load_done_i)
  `MRJ_ASSUME(LoadEnds, !rst_ni || 32'(load_age_q) < LoadLimit || !load_busy_i)
  `MRJ_ASSUME(JobStable, !rst_ni || !settled_q || !settled || job_i == job_q)

  // Capture and result FIFO rules of the control unit
  `MRJ_ASSUME(NoCaptureInJob, !rst_ni || !job_running || !cap_status_i.busy)
  `MRJ_ASSUME(ResultRoom, !rst_ni || !job_running || !result_full_i)

  // Job fields within the proved range
  logic [PointW:0] fft_n;
  logic            tiled;

  assign fft_n = (PointW + 1)'(16) << job_i.fft_size;
  assign tiled = ({1'b0, job_i.freq_step_bins} == fft_n);

  logic fields_in_range;

  assign fields_in_range = job_i.fft_size == FFT_16 && job_i.freq_count inside {7'd1, 7'd2} &&
      job_i.freq_step_bins inside {7'd2, 7'd16} && job_i.repeats inside {8'd1, 8'd2} &&
      job_i.phase_count != '0 && 32'(job_i.phase_count) <= 2 * NumBranches &&
      job_i.code_len != '0 && job_i.phase_start < {job_i.code_len, 1'b0} &&
      job_i.phase_count <= {job_i.code_len, 1'b0};

  `MRJ_ASSUME(FieldRange, !rst_ni || !settled || fields_in_range)

  // Neighbour bounds, fixed for the run
  logic [BoundW-1:0] init_bound_q;
  logic [BoundW-1:0] seek_bound_q;
  logic [BoundW-1:0] first_bound_q;
  logic [BoundW-1:0] next_bound_q;
  logic [BoundW-1:0] rd_bound_q;
  logic [BoundW-1:0] blk_bound_q;
  logic [BoundW-1:0] res_bound_q;

  always_ff @(posedge clk_i) begin
    init_bound_q  <= init_bound_i;
    seek_bound_q  <= seek_bound_i;
    first_bound_q <= first_bound_i;
    next_bound_q  <= next_bound_i;
    rd_bound_q    <= rd_bound_i;
    blk_bound_q   <= blk_bound_i;
    res_bound_q   <= res_bound_i;
  end

  logic bounds_held;

  assign bounds_held = init_bound_i == init_bound_q && seek_bound_i == seek_bound_q &&
      first_bound_i == first_bound_q && next_bound_i == next_bound_q &&
      rd_bound_i == rd_bound_q && blk_bound_i == blk_bound_q && res_bound_i == res_bound_q;

  `MRJ_ASSUME(BoundsFixed, formal_first_q || bounds_held)

  // Front end: ready within the bound of the job start or of the last pass
  // kind, and held until the next pass fires
  typedef enum logic [1:0] {
    REF_INIT,
    REF_SEEK,
    REF_FIRST,
    REF_NEXT
  } ref_e;

  ref_e              ref_q;
  logic [BoundW-1:0] ref_bound;
  logic [  BoundW:0] since_q;
  logic              ready_seen_q;

  always_comb begin
    unique case (ref_q)
      REF_INIT:  ref_bound = init_bound_q;
      REF_SEEK:  ref_bound = seek_bound_q;
      REF_FIRST: ref_bound = first_bound_q;
      default:   ref_bound = next_bound_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q        <= REF_INIT;
      since_q      <= '0;
      ready_seen_q <= 1'b0;
    end else if (job_start || fire) begin
      ref_q        <= job_start ? REF_INIT :
                      pass_cmd.seek ? REF_SEEK : pass_cmd.first_window ? REF_FIRST : REF_NEXT;
      since_q <= (BoundW + 1)'(1);
      ready_seen_q <= 1'b0;
    end else begin
      if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (pass_ready_i) begin
        ready_seen_q <= 1'b1;
      end
    end
  end

  `MRJ_ASSUME(PassReadyInTime, !rst_ni || !running || since_q < {1'b0, ref_bound} || pass_ready_i)
  `MRJ_ASSUME(PassReadyHeld, !rst_ni || !running || !ready_seen_q || pass_ready_i)

  // Back end: each command taken within its bound, and the result only once
  // every command of the job is taken and then within res_bound cycles
  logic            drained;
  logic [BoundW:0] rd_wait_q;
  logic [BoundW:0] blk_wait_q;
  logic [BoundW:0] res_wait_q;

  assign drained = running && fired_q && !u_seq.issuing_q && u_seq.rd_count == '0 &&
                   u_seq.blk_count == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q  <= '0;
      blk_wait_q <= '0;
      res_wait_q <= '0;
    end else begin
      rd_wait_q  <= (rd_cmd_valid && !rd_cmd_ready_i) ? rd_wait_q + 1'b1 : '0;
      blk_wait_q <= (blk_valid && !blk_ready_i) ? blk_wait_q + 1'b1 : '0;
      res_wait_q <= !drained ? '0 : (res_wait_q != '1) ? res_wait_q + 1'b1 : res_wait_q;
    end
  end

  `MRJ_ASSUME(RdTaken, !rst_ni || rd_wait_q < {1'b0, rd_bound_q} || rd_cmd_ready_i)
  `MRJ_ASSUME(BlkTaken, !rst_ni || blk_wait_q < {1'b0, blk_bound_q} || blk_ready_i)
  `MRJ_ASSUME(ResultAfterCommands, !rst_ni || !res_valid_i || drained)
  `MRJ_ASSUME(ResultInTime, !rst_ni || !drained || res_wait_q < {1'b0, res_bound_q} || res_valid_i)

  // Passes by kind: seek passes over the job, the others per group
  logic [CountW-1:0] groups;
  logic [CountW-1:0] points;
  logic [CountW-1:0] halves;
  logic [CountW-1:0] first_per_group;
  logic [CountW-1:0] next_per_group;
  logic [CountW-1:0] seek_fires_q;
  logic [CountW-1:0] first_fires_q;
  logic [CountW-1:0] next_fires_q;
  logic [CountW-1:0] first_fires_d;
  logic [CountW-1:0] next_fires_d;
  logic              group_end;

  assign groups = CountW'((32'(job_i.phase_count) + NumBranches - 1) >> $clog2(NumBranches));
  assign points = CountW'(job_i.freq_count) + (tiled ? CountW'(2) : '0);
  assign halves = job_i.scpc ? CountW'(2) : CountW'(1);
  assign first_per_group = points * halves - CountW'(1);
  assign next_per_group = points * halves * (CountW'(job_i.repeats) - CountW'(1));
  assign group_end = fire && u_seq.last_repeat && u_seq.last_half && u_seq.last_point;

  always_comb begin
    first_fires_d = first_fires_q;
    next_fires_d  = next_fires_q;
    if (fire && !pass_cmd.seek) begin
      if (pass_cmd.first_window) begin
        first_fires_d = first_fires_q + CountW'(1);
      end else begin
        next_fires_d = next_fires_q + CountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seek_fires_q  <= '0;
      first_fires_q <= '0;
      next_fires_q  <= '0;
      fired_q       <= 1'b0;
    end else if (load) begin
      seek_fires_q  <= '0;
      first_fires_q <= '0;
      next_fires_q  <= '0;
      fired_q       <= 1'b0;
    end else if (fire) begin
      fired_q       <= 1'b1;
      seek_fires_q  <= seek_fires_q + CountW'(pass_cmd.seek);
      first_fires_q <= group_end ? '0 : first_fires_d;
      next_fires_q  <= group_end ? '0 : next_fires_d;
    end
  end

  // Gaps: the first pass after the load, each pass after the one before, and
  // the result after the last pass
  logic [ GapW-1:0] queue_wait;
  logic [ GapW-1:0] queue_gap;
  logic [ GapW-1:0] seek_gap;
  logic [ GapW-1:0] first_gap;
  logic [ GapW-1:0] next_gap;
  logic [ GapW-1:0] start_gap;
  logic [ GapW-1:0] end_gap;
  logic [ GapW-1:0] gap_q;
  logic [TimeW-1:0] wait_q;

  function automatic logic [GapW-1:0] larger(logic [GapW-1:0] a, logic [GapW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  assign queue_wait = larger(GapW'(rd_bound_q), GapW'(blk_bound_q));
  assign queue_gap = queue_wait + GapW'(2);
  assign seek_gap = larger(GapW'(seek_bound_q), queue_gap);
  assign first_gap = larger(GapW'(first_bound_q), queue_gap);
  assign next_gap = larger(GapW'(next_bound_q), queue_gap);
  assign start_gap = GapW'(LoadLimit + 2) + larger(GapW'(init_bound_q), GapW'(1));
  assign end_gap = GapW'(2) * queue_wait + GapW'(3) + GapW'(res_bound_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q  <= '0;
      wait_q <= '0;
    end else if (load) begin
      gap_q  <= start_gap;
      wait_q <= TimeW'(1);
    end else if (fire) begin
      gap_q  <= last_fire ? end_gap : pass_cmd.seek ? seek_gap :
                pass_cmd.first_window ? first_gap : next_gap;
      wait_q <= TimeW'(1);
    end else if (wait_q != '1) begin
      wait_q <= wait_q + TimeW'(1);
    end
  end

  // Every gap within its bound, and the commands of each pass
  if (Part == 0) begin : g_gaps
    `MRJ_PROVE(GapInBound, !rst_ni || !settled || result_write || fire || wait_q < TimeW'(gap_q))
    `MRJ_PROVE(GapAtEvent,
               !rst_ni || !settled || !(result_write || fire) || wait_q <= TimeW'(gap_q))

    // Helpers: the waits stay within their bounds, a full command FIFO has
    // waited since the last pass, the last commands drain in turn, and the
    // time since the last pass is counted twice
    `MRJ_PROVE(HelperRdWait, !rst_ni || rd_wait_q <= {1'b0, rd_bound_q})
    `MRJ_PROVE(HelperBlkWait, !rst_ni || blk_wait_q <= {1'b0, blk_bound_q})
    `MRJ_PROVE(HelperReadySeen,
               !rst_ni || !running || since_q <= {1'b0, ref_bound} || ready_seen_q || pass_ready_i)
    `MRJ_PROVE(
        HelperRdFull,
        !rst_ni || !running || !fired_q || u_seq.rd_count != 2'd2 || TimeW'(rd_wait_q) >= wait_q)
    `MRJ_PROVE(
        HelperBlkFull,
        !rst_ni || !running || !fired_q || u_seq.blk_count != 2'd2 || TimeW'(blk_wait_q) >= wait_q)
    `MRJ_PROVE(HelperRdDrain,
               !rst_ni || !running || !fired_q || u_seq.issuing_q ||
               u_seq.rd_count != 2'd1 || wait_q <= TimeW'(rd_wait_q) + TimeW'(rd_bound_q) + 2)
    `MRJ_PROVE(HelperBlkDrain,
               !rst_ni || !running || !fired_q || u_seq.issuing_q ||
               u_seq.blk_count != 2'd1 || wait_q <= TimeW'(blk_wait_q) + TimeW'(blk_bound_q) + 2)
    `MRJ_PROVE(HelperEnd,
               !rst_ni || !drained || wait_q <= TimeW'(res_wait_q) + 2 * TimeW'(queue_wait) + 3)
    `MRJ_PROVE(HelperSince,
               !rst_ni || !running || !u_seq.issuing_q || !fired_q ||
               since_q == '1 || TimeW'(since_q) == wait_q)

    // Commands: one slot and one block command with every pass, seek first
    `MRJ_PROVE(CommandsWithPass, !rst_ni || !fire || (u_seq.rd_room && u_seq.blk_room))
    `MRJ_PROVE(PassOnlyInRun, !rst_ni || !pass_valid || running)
    `MRJ_PROVE(SeekOpensJob, !rst_ni || !fire || fired_q || pass_cmd.seek)
    `MRJ_PROVE(SeekIsFirstWindow, !rst_ni || !fire || !pass_cmd.seek || pass_cmd.first_window)
    `MRJ_PROVE(CommandsInJob, !rst_ni || job_running || (!rd_cmd_valid && !blk_valid))
  end

  // Pass counts: G groups, and in each group P' x H - 1 first windows without
  // seek and P' x H x (R - 1) later windows. The helpers tie the counts to the
  // loop registers.
  if (Part == 1) begin : g_counts
    logic [CountW-1:0] index;
    logic [CountW-1:0] first_done;
    logic [CountW-1:0] next_done;
    logic              issuing;

    assign index = CountW'(u_seq.point_q - u_seq.point_low) * halves + CountW'(u_seq.half_q);
    assign first_done = (u_seq.repeat_q != '0) ? index : (index != '0) ? index - CountW'(1) : '0;
    assign next_done = index * (CountW'(job_i.repeats) - CountW'(1)) +
                       ((u_seq.repeat_q != '0) ? CountW'(u_seq.repeat_q) - CountW'(1) : '0);
    assign issuing = running && u_seq.issuing_q;

    `MRJ_PROVE(SeekCount, !rst_ni || !finished || seek_fires_q == groups)
    `MRJ_PROVE(FirstCount, !rst_ni || !group_end || first_fires_d == first_per_group)
    `MRJ_PROVE(NextCount, !rst_ni || !group_end || next_fires_d == next_per_group)
    `MRJ_PROVE(LastPassEndsGroup, !rst_ni || !last_fire || group_end)

    `MRJ_PROVE(HelperGroups,
               !rst_ni || !running || (u_seq.left_q != '0 &&
               32'(job_i.phase_count) - 32'(u_seq.left_q) ==
               NumBranches * (32'(seek_fires_q) - 32'(!u_seq.seek_q))))
    `MRJ_PROVE(HelperLastGroup, !rst_ni || !running || u_seq.issuing_q || u_seq.last_group)
    `MRJ_PROVE(HelperLoops,
               !rst_ni || !running ||
               (u_seq.point_q >= u_seq.point_low && u_seq.point_q <= u_seq.point_high &&
                (job_i.scpc || !u_seq.half_q) && u_seq.repeat_q < job_i.repeats))
    `MRJ_PROVE(HelperFirst, !rst_ni || !issuing || first_fires_q == first_done)
    `MRJ_PROVE(HelperNext, !rst_ni || !issuing || next_fires_q == next_done)
    `MRJ_PROVE(HelperSeek,
               !rst_ni || !issuing || u_seq.seek_q == (index == '0 && u_seq.repeat_q == '0))
  end

  // Commands held until taken, and no pass after the job's last one
  if (Part == 3) begin : g_held
    logic      pass_held_q;
    logic      rd_held_q;
    logic      blk_held_q;
    pass_cmd_t pass_last_q;
    slot_cmd_t rd_last_q;
    blk_cmd_t  blk_last_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_held_q <= 1'b0;
        rd_held_q   <= 1'b0;
        blk_held_q  <= 1'b0;
      end else begin
        pass_held_q <= pass_valid && !pass_ready_i;
        rd_held_q   <= rd_cmd_valid && !rd_cmd_ready_i;
        blk_held_q  <= blk_valid && !blk_ready_i;
      end
    end

    always_ff @(posedge clk_i) begin
      pass_last_q <= pass_cmd;
      rd_last_q   <= rd_cmd;
      blk_last_q  <= blk_cmd;
    end

    `MRJ_PROVE(PassHeld, !rst_ni || !pass_held_q || (pass_valid && pass_cmd == pass_last_q))
    `MRJ_PROVE(RdHeld, !rst_ni || !rd_held_q || (rd_cmd_valid && rd_cmd == rd_last_q))
    `MRJ_PROVE(BlkHeld, !rst_ni || !blk_held_q || (blk_valid && blk_cmd == blk_last_q))
    `MRJ_PROVE(NoPassAfterLast, !rst_ni || !fire || !last_fired_q)

    // A job starts only once the job before it has written its result
    logic ended_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ended_q <= 1'b1;
      end else if (job_start) begin
        ended_q <= 1'b0;
      end else if (result_write) begin
        ended_q <= 1'b1;
      end
    end

    `MRJ_PROVE(StartAfterResult, !rst_ni || !job_start || ended_q)
    `MRJ_PROVE(HelperEnded, !rst_ni || ended_q == !running)
    `MRJ_PROVE(HelperLastIssued,
               !rst_ni || !last_fired_q || (!u_seq.issuing_q && (running || u_seq.state_q == 3'd0)))
    `MRJ_PROVE(HelperRdPointers,
               !rst_ni || u_seq.u_rd_fifo.count_q <= 2'd2 &&
               (u_seq.u_rd_fifo.count_q == 2'd1) ==
               (u_seq.u_rd_fifo.wr_ptr_q != u_seq.u_rd_fifo.rd_ptr_q))
    `MRJ_PROVE(HelperBlkPointers,
               !rst_ni || u_seq.u_blk_fifo.count_q <= 2'd2 &&
               (u_seq.u_blk_fifo.count_q == 2'd1) ==
               (u_seq.u_blk_fifo.wr_ptr_q != u_seq.u_blk_fifo.rd_ptr_q))
  end

  // Group phase below 2C, by induction on the phase and the phases left
  if (Part == 2) begin : g_phase
    `MRJ_PROVE(GroupPhaseInCode, !rst_ni || !fire || pass_cmd.group_phase < {job_i.code_len, 1'b0})
    `MRJ_PROVE(HelperPhase,
               !rst_ni || !running || (u_seq.phase_q < {job_i.code_len, 1'b0} &&
               u_seq.left_q != '0 && u_seq.left_q <= {1'b0, job_i.code_len, 1'b0}))
  end

  `MRJ_REACH(TwoGroupsDone, finished && groups == 2 && job_i.scpc && job_i.repeats == 2)
  `MRJ_REACH(TiledDone, finished && tiled)
  `MRJ_REACH(PassGapReached, fire && fired_q && wait_q == TimeW'(gap_q) && gap_q > 3)
  `MRJ_REACH(EndGapReached, finished && wait_q + 1 == TimeW'(gap_q) && gap_q > 5)

  logic unused_outputs;

  assign unused_outputs = ^{abort, mem_running, weil_running, rd_cmd, res_ready};

endmodule
