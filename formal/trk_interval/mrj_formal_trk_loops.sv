// Tracking loops with the arithmetic core cut, free intervals, starts and tags

`include "mrj_formal.svh"

module mrj_formal_trk_loops
  import mrj_trk_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic            [NumChannels-1:0][RunTagW-1:0] tags_i,
    input logic            [     StampW-1:0]              cycle_i,
    input trk_profile_t    [NumProfiles-1:0]              profiles_i,
    input trk_lock_cfg_t                                  lock_cfg_i,
    input logic                                           start_valid_i,
    input trk_chan_start_t                                start_i,
    input logic                                           interval_valid_i,
    input trk_interval_t                                  interval_i,
    input logic                                           update_ready_i,
    input logic                                           status_ready_i
);

  `MRJ_RESET_FIRST

  // Ctrl and sync hold an offer until it is taken
  logic start_ready;
  logic interval_ready;
  logic start_valid_q;
  logic start_ready_q;
  trk_chan_start_t start_q;
  logic interval_valid_q;
  logic interval_ready_q;
  trk_interval_t interval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q    <= 1'b0;
      start_ready_q    <= 1'b0;
      interval_valid_q <= 1'b0;
      interval_ready_q <= 1'b0;
    end else begin
      start_valid_q    <= start_valid_i;
      start_ready_q    <= start_ready;
      interval_valid_q <= interval_valid_i;
      interval_ready_q <= interval_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    start_q    <= start_i;
    interval_q <= interval_i;
  end

  `MRJ_ASSUME(
      StartHeld,
      !rst_ni || !(start_valid_q && !start_ready_q) || (start_valid_i && start_i == start_q))
  `MRJ_ASSUME(
      IntervalHeld,
      !rst_ni || !(interval_valid_q && !interval_ready_q) || (interval_valid_i && interval_i == interval_q))

  // The core is cut by the script. It reports done once for each start, with
  // the interval's channel and tag, as the loops' own assertions state.
  logic core_running_q;
  trk_update_t core_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_running_q <= 1'b0;
    end else if (u_loops.core_start) begin
      core_running_q <= 1'b1;
    end else if (u_loops.core_done) begin
      core_running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    core_update_q <= u_loops.core_update;
  end

  `MRJ_ASSUME(CoreDoneAfterStart, !rst_ni || !u_loops.core_done || core_running_q)
  `MRJ_ASSUME(
      CoreUpdateOfInterval,
      !rst_ni || !u_loops.core_done || (u_loops.core_update.channel == u_loops.interval_q.channel && u_loops.core_update.tag == u_loops.interval_q.tag))
  `MRJ_ASSUME(CoreHeld, formal_first_q || u_loops.core_done || u_loops.core_update == core_update_q)

  // Unit under proof
  logic update_valid;
  trk_update_t update;
  logic status_valid;
  trk_loop_status_t status;
  logic time_valid;
  logic [StampW-1:0] update_time;

  mrj_trk_loops u_loops (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tags_i             (tags_i),
      .cycle_i            (cycle_i),
      .profiles_i         (profiles_i),
      .lock_cfg_i         (lock_cfg_i),
      .chan_start_valid_i (start_valid_i),
      .chan_start_ready_o (start_ready),
      .chan_start_i       (start_i),
      .interval_valid_i   (interval_valid_i),
      .interval_ready_o   (interval_ready),
      .interval_i         (interval_i),
      .update_valid_o     (update_valid),
      .update_ready_i     (update_ready_i),
      .update_o           (update),
      .status_valid_o     (status_valid),
      .status_ready_i     (status_ready_i),
      .status_o           (status),
      .update_time_valid_o(time_valid),
      .update_time_o      (update_time)
  );

  // Helper invariants for the induction: the loop RAM holds the run's tag, and
  // the interval the loops hold is the checker's
  localparam int unsigned EntryW = RunTagW + $bits(trk_loop_cfg_t) + $bits(trk_loop_chan_t);
  localparam int unsigned RamW = 5 * 32;
  localparam int unsigned EntryWords = (EntryW + RamW - 1) / RamW;
  localparam int unsigned WordW = $clog2(EntryWords);
  localparam int unsigned TagWord = (EntryW - 1) / RamW;
  localparam int unsigned TagBit = EntryW - RunTagW - TagWord * RamW;

  // Loop phases in the order of their declaration
  localparam logic [2:0] PhaseIdle = 3'd0;
  localparam logic [2:0] PhaseFetch = 3'd1;
  localparam logic [2:0] PhaseRead = 3'd2;
  localparam logic [2:0] PhaseLoad = 3'd3;
  localparam logic [2:0] PhaseRun = 3'd4;

  logic [ChannelW-1:0] watch;
  logic [RamW-1:0] tag_row;
  logic [RamW-1:0] read_row;
  logic [RunTagW-1:0] run_tag;
  logic held;
  logic checker_restarted;
  logic [RunTagW-1:0] held_tag;

  assign watch = u_loops.u_interval_watch.watch_q;
  assign run_tag = u_loops.u_interval_watch.g_watch[0].u_checks.tag_q;
  assign held = u_loops.u_interval_watch.g_watch[0].u_checks.held_q;
  assign checker_restarted = u_loops.u_interval_watch.g_watch[0].u_checks.restarted_q;
  assign held_tag = u_loops.u_interval_watch.g_watch[0].u_checks.held_tag_q;

  for (genvar bank = 0; bank < 5; bank++) begin : g_bank
    assign tag_row[bank*32+:32] = u_loops.g_bank[bank].u_ram.g_masked.u_ram.g_flops.mem_q[{
      watch, WordW'(TagWord)
    }];
    assign read_row[bank*32+:32] = u_loops.g_bank[bank].u_ram.g_masked.u_ram.g_flops.rdata_q;
  end

  `MRJ_PROVE(
      HelpRamTag,
      !rst_ni || !u_loops.u_interval_watch.g_watch[0].u_checks.started_q || tag_row[TagBit+:RunTagW] == run_tag)
  `MRJ_PROVE(
      HelpHeld,
      !rst_ni || !held || (u_loops.interval_q.channel == watch && u_loops.interval_q.tag == held_tag))
  `MRJ_PROVE(
      HelpHeldChannel,
      !rst_ni || u_loops.phase_q == PhaseIdle || held == (u_loops.interval_q.channel == watch))
  `MRJ_PROVE(HelpHeldStarted,
             !rst_ni || !held || u_loops.u_interval_watch.g_watch[0].u_checks.started_q)
  `MRJ_PROVE(
      HelpCapture,
      !rst_ni || !u_loops.capture_q || u_loops.phase_q == PhaseFetch || u_loops.phase_q == PhaseRead)
  `MRJ_PROVE(
      HelpRestarted,
      !rst_ni || !(held && u_loops.phase_q != PhaseIdle) || u_loops.restarted_q == checker_restarted)
  `MRJ_PROVE(
      HelpReadTag,
      !rst_ni || !(held && !checker_restarted && u_loops.capture_q && 32'(u_loops.capture_word_q) == TagWord) || read_row[TagBit+:RunTagW] == run_tag)
  `MRJ_PROVE(
      HelpEntryTag,
      !rst_ni || !(held && !checker_restarted && u_loops.phase_q == PhaseLoad) || u_loops.entry.tag == run_tag)
  `MRJ_PROVE(
      HelpRunCurrent,
      !rst_ni || !(held && u_loops.phase_q == PhaseRun) || checker_restarted || held_tag == run_tag)
  `MRJ_PROVE(
      HelpRunEntryTag,
      !rst_ni || !(held && !checker_restarted && u_loops.phase_q == PhaseRun) || u_loops.entry.tag == run_tag)
  `MRJ_PROVE(HelpBackIdle, !rst_ni || u_loops.back_busy_q || u_loops.back_word_q == '0)
  `MRJ_PROVE(HelpFetchIdle, !rst_ni || u_loops.phase_q == PhaseFetch || u_loops.fetch_word_q == '0)
  `MRJ_PROVE(
      HelpBackPhase,
      !rst_ni || !u_loops.back_busy_q || ((u_loops.phase_q == PhaseIdle || u_loops.phase_q == PhaseFetch) && u_loops.fetch_word_q == '0))
  `MRJ_PROVE(
      HelpBackTag,
      !rst_ni || !(u_loops.back_busy_q && u_loops.core_update.channel == watch) || (u_loops.entry.tag == run_tag && u_loops.u_interval_watch.g_watch[0].u_checks.started_q))
  `MRJ_PROVE(HelpCoreRunning, !rst_ni || core_running_q == (u_loops.phase_q == PhaseRun))

  logic unused_outputs;
  assign unused_outputs = ^{update_valid, update, status_valid, status, time_valid, update_time};

endmodule
