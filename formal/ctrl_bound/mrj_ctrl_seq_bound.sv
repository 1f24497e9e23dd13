// Simulation side of the sequencer job-bound proof, bound into mrj_ctrl_seq

`include "mrj_assert.svh"

module mrj_ctrl_seq_bound
  import mrj_pkg::*;
#(
    parameter  int unsigned LoadLimit      = 16,
    parameter  bit          NeighbourRules = 1'b1,
    localparam int unsigned CountW         = 32
) (
    input logic            clk_i,
    input logic            rst_ni,
    input job_desc_t       job_i,
    input logic      [2:0] state_q,
    input logic            load_o,
    input logic            job_start_o,
    input logic            job_running_o,
    input logic            result_write_o,
    input result_t         result_o,
    input logic            pass_valid_o,
    input logic            pass_ready_i,
    input pass_cmd_t       pass_o,
    input logic            last_of_job,
    input logic            rd_room,
    input logic            blk_room,
    input logic            rd_cmd_valid_o,
    input logic            rd_cmd_ready_i,
    input logic            blk_valid_o,
    input logic            blk_ready_i,
    input logic            issuing_q,
    input logic      [1:0] rd_count,
    input logic      [1:0] blk_count,
    input logic            res_valid_i
);

  localparam logic [2:0] StateRun = 3'd4;

  logic fire;
  logic running;

  assign fire    = pass_valid_o && pass_ready_i;
  assign running = (state_q == StateRun);

  // Passes by kind: seek passes over the job, the others per group
  logic [CountW-1:0] groups;
  logic [CountW-1:0] points;
  logic [CountW-1:0] halves;
  logic [CountW-1:0] seek_fires_q;
  logic [CountW-1:0] first_fires_q;
  logic [CountW-1:0] next_fires_q;
  logic [CountW-1:0] first_per_group;
  logic [CountW-1:0] next_per_group;
  logic              tiled;
  logic              fired_q;
  logic              finished;

  assign tiled = ({1'b0, job_i.freq_step_bins} == ((PointW + 1)'(16) << job_i.fft_size));
  assign groups = (CountW'(job_i.phase_count) + NumBranches - 1) >> $clog2(NumBranches);
  assign points = CountW'(job_i.freq_count) + (tiled ? 2 : 0);
  assign halves = job_i.scpc ? 2 : 1;
  assign first_per_group = points * halves - 1;
  assign next_per_group = points * halves * (CountW'(job_i.repeats) - 1);
  assign finished = result_write_o && result_o.status == STATUS_DONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seek_fires_q  <= '0;
      first_fires_q <= '0;
      next_fires_q  <= '0;
      fired_q       <= 1'b0;
    end else if (load_o) begin
      seek_fires_q  <= '0;
      first_fires_q <= '0;
      next_fires_q  <= '0;
      fired_q       <= 1'b0;
    end else if (fire) begin
      fired_q <= 1'b1;
      if (pass_o.seek) begin
        seek_fires_q <= seek_fires_q + 1;
      end else if (pass_o.first_window) begin
        first_fires_q <= first_fires_q + 1;
      end else begin
        next_fires_q <= next_fires_q + 1;
      end
    end
  end

  // Job duration of the specification, with the table build charged to every
  // Weil job
  logic [CountW-1:0] fft_n;
  logic [CountW-1:0] window_branches;
  logic [CountW-1:0] window_bins;
  logic [CountW-1:0] back_end;
  logic [CountW-1:0] next_pass;
  logic [CountW-1:0] first_pass;
  logic [CountW-1:0] seek_pass;
  logic [CountW-1:0] start_time;
  logic [CountW-1:0] end_time;
  logic [CountW-1:0] job_bound;

  assign fft_n = CountW'(16) << job_i.fft_size;
  assign window_branches = (2 * CountW'(job_i.excl_phase) + 1 < NumBranches) ?
      2 * CountW'(job_i.excl_phase) + 1 : NumBranches;
  assign window_bins = (2 * CountW'(job_i.excl_bin) + 1 < fft_n) ? 2 * CountW'(job_i.excl_bin) + 1 :
      fft_n;
  assign back_end = 2 * NumBranches * fft_n + 2 * fft_n + window_branches * window_bins + 64;
  assign next_pass = CountW'(job_i.seg_count) * (CountW'(job_i.seg_len) + NumBranches / 4 + 7) +
                     back_end + fft_n + 32;
  assign first_pass = next_pass + NumBranches + 16;
  assign seek_pass = first_pass + CountW'(job_i.code_len);
  assign start_time = (job_i.code_src == CODE_WEIL) ? 1044 + (CountW'(job_i.weil_prime) >> 1) : 18;
  assign end_time = seek_pass + 4 * back_end + 200;
  assign job_bound = 18 + start_time + groups * seek_pass +
                     groups * first_per_group * first_pass + groups * next_per_group * next_pass +
                     end_time;

  `MRJ_ASSERT(JobInSpecBound, finished |-> result_o.cycles <= job_bound)

  `MRJ_ASSERT(SeekCount, finished |-> seek_fires_q == groups)
  `MRJ_ASSERT(FirstCount, finished |-> first_fires_q == groups * first_per_group)
  `MRJ_ASSERT(NextCount, finished |-> next_fires_q == groups * next_per_group)

  // Commands of each pass
  `MRJ_ASSERT(CommandsWithPass, fire |-> rd_room && blk_room)
  `MRJ_ASSERT(PassOnlyInRun, pass_valid_o |-> running)
  `MRJ_ASSERT(SeekOpensJob, fire && !fired_q |-> pass_o.seek)
  `MRJ_ASSERT(SeekIsFirstWindow, fire && pass_o.seek |-> pass_o.first_window)
  `MRJ_ASSERT(GroupPhaseInCode, fire |-> pass_o.group_phase < {job_i.code_len, 1'b0})
  `MRJ_ASSERT(CommandsInJob, !job_running_o |-> !rd_cmd_valid_o && !blk_valid_o)

  // Gaps against the waits the neighbours actually took in this job: the
  // ready after the job start or the last pass, and the longest wait of a slot
  // or block command
  logic [CountW-1:0] since_q;
  logic [CountW-1:0] ready_at_q;
  logic              ready_seen_q;
  logic              dropped_q;
  logic [CountW-1:0] rd_wait_q;
  logic [CountW-1:0] blk_wait_q;
  logic [CountW-1:0] queue_wait_q;
  logic [CountW-1:0] since_load_q;
  logic [CountW-1:0] queue_wait;
  logic [CountW-1:0] longest_wait;
  logic [CountW-1:0] ready_wait;
  logic [CountW-1:0] allowed;
  logic [CountW-1:0] start_allowed;
  logic              drained;
  logic [CountW-1:0] drained_for_q;

  assign queue_wait   = (rd_wait_q > blk_wait_q) ? rd_wait_q : blk_wait_q;
  assign longest_wait = (queue_wait > queue_wait_q) ? queue_wait : queue_wait_q;
  assign ready_wait   = ready_seen_q ? ready_at_q : since_q;
  assign drained      = running && fired_q && !issuing_q && rd_count == '0 && blk_count == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q       <= '0;
      ready_at_q    <= '0;
      ready_seen_q  <= 1'b0;
      dropped_q     <= 1'b0;
      rd_wait_q     <= '0;
      blk_wait_q    <= '0;
      queue_wait_q  <= '0;
      since_load_q  <= '0;
      drained_for_q <= '0;
    end else begin
      drained_for_q <= drained ? drained_for_q + 1 : '0;
      since_load_q <= load_o ? 1 : since_load_q + 1;
      rd_wait_q    <= (rd_cmd_valid_o && !rd_cmd_ready_i) ? rd_wait_q + 1 : '0;
      blk_wait_q   <= (blk_valid_o && !blk_ready_i) ? blk_wait_q + 1 : '0;
      queue_wait_q <= load_o ? '0 : longest_wait;
      if (job_start_o || fire) begin
        since_q      <= 1;
        ready_seen_q <= 1'b0;
        dropped_q    <= 1'b0;
        ready_at_q   <= '0;
      end else begin
        since_q <= since_q + 1;
        if (running && ready_seen_q && !pass_ready_i) begin
          dropped_q <= 1'b1;
        end
        if (pass_ready_i && !ready_seen_q) begin
          ready_seen_q <= 1'b1;
          ready_at_q   <= since_q;
        end
      end
    end
  end

  assign allowed = (ready_wait > longest_wait + 2) ? ready_wait : longest_wait + 2;
  assign start_allowed = LoadLimit + 2 + ((ready_wait > 1) ? ready_wait : 1);

  // The bound holds where the front end keeps its ready until the pass fires,
  // which a unit testbench with random stalls does not always do
  if (NeighbourRules) begin : g_neighbours
    `MRJ_ASSERT(ReadyHeld, running && ready_seen_q && !fire |-> pass_ready_i)
    `MRJ_ASSERT(ResultAfterCommands, res_valid_i && running |-> drained)
  end

  `MRJ_ASSERT(GapInBound, fire && fired_q && !dropped_q |-> since_q <= allowed)
  `MRJ_ASSERT(EndInBound, finished |-> since_q <= 2 * longest_wait + 3 + drained_for_q)
  `MRJ_ASSERT(FirstPassInTime, fire && !fired_q && !dropped_q |-> since_load_q <= start_allowed)

  `MRJ_COVER(BoundByCommandQueue, fire && fired_q && longest_wait + 2 > ready_wait)

  logic unused_last;

  assign unused_last = last_of_job;

endmodule

// The control unit's own testbench drives pass_ready with random stalls
`ifdef MRJ_FREE_NEIGHBOURS
bind mrj_ctrl_seq mrj_ctrl_seq_bound #(
    .NeighbourRules(1'b0)
) u_seq_bound (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job_i),
    .state_q       (state_q),
    .load_o        (load_o),
    .job_start_o   (job_start_o),
    .job_running_o (job_running_o),
    .result_write_o(result_write_o),
    .result_o      (result_o),
    .pass_valid_o  (pass_valid_o),
    .pass_ready_i  (pass_ready_i),
    .pass_o        (pass_o),
    .last_of_job   (rd_next.last_of_job),
    .rd_room       (rd_room),
    .blk_room      (blk_room),
    .rd_cmd_valid_o(rd_cmd_valid_o),
    .rd_cmd_ready_i(rd_cmd_ready_i),
    .blk_valid_o   (blk_valid_o),
    .blk_ready_i   (blk_ready_i),
    .issuing_q     (issuing_q),
    .rd_count      (rd_count),
    .blk_count     (blk_count),
    .res_valid_i   (res_valid_i)
);
`else
bind mrj_ctrl_seq mrj_ctrl_seq_bound u_seq_bound (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job_i),
    .state_q       (state_q),
    .load_o        (load_o),
    .job_start_o   (job_start_o),
    .job_running_o (job_running_o),
    .result_write_o(result_write_o),
    .result_o      (result_o),
    .pass_valid_o  (pass_valid_o),
    .pass_ready_i  (pass_ready_i),
    .pass_o        (pass_o),
    .last_of_job   (rd_next.last_of_job),
    .rd_room       (rd_room),
    .blk_room      (blk_room),
    .rd_cmd_valid_o(rd_cmd_valid_o),
    .rd_cmd_ready_i(rd_cmd_ready_i),
    .blk_valid_o   (blk_valid_o),
    .blk_ready_i   (blk_ready_i),
    .issuing_q     (issuing_q),
    .rd_count      (rd_count),
    .blk_count     (blk_count),
    .res_valid_i   (res_valid_i)
);
`endif
