// Loops unit of the tracking engine
//
// We take one interval at a time, read its channel's loop state and settings
// from the loop-state RAM and run the arithmetic core on them. The core updates
// the fetched entry in place, and when it is done we write the entry back,
// unless the channel was restarted in the meantime, and hand the update to
// corr and the status to ctrl. A start writes the channel's settings and a
// cleared state into the same RAM. Every RAM access moves a whole channel
// entry, four words in four cycles.

`include "mrj_assert.svh"

module mrj_trk_loops
  import mrj_trk_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic             [NumChannels-1:0][RunTagW-1:0] tags_i,
    input  logic             [     StampW-1:0]              cycle_i,
    input  trk_profile_t     [NumProfiles-1:0]              profiles_i,
    input  trk_lock_cfg_t                                   lock_cfg_i,
    input  logic                                            chan_start_valid_i,
    output logic                                            chan_start_ready_o,
    input  trk_chan_start_t                                 chan_start_i,
    input  logic                                            interval_valid_i,
    output logic                                            interval_ready_o,
    input  trk_interval_t                                   interval_i,
    output logic                                            update_valid_o,
    input  logic                                            update_ready_i,
    output trk_update_t                                     update_o,
    output logic                                            status_valid_o,
    input  logic                                            status_ready_i,
    output trk_loop_status_t                                status_o,
    output logic                                            update_time_valid_o,
    output logic             [     StampW-1:0]              update_time_o
);

  typedef struct packed {
    logic [RunTagW-1:0] tag;
    trk_loop_cfg_t      cfg;
    trk_loop_chan_t     state;
  } loop_entry_t;

  // Five 256 x 32 banks with four words a channel. They take about half the
  // area of nine 64 x 64 banks with one word a channel.
  localparam int unsigned EntryW = $bits(loop_entry_t);
  localparam int unsigned StateW = $bits(trk_loop_chan_t);
  localparam int unsigned BankW = 32;
  localparam int unsigned NumBanks = 5;
  localparam int unsigned RamW = NumBanks * BankW;
  localparam int unsigned EntryWords = (EntryW + RamW - 1) / RamW;
  localparam int unsigned WordW = $clog2(EntryWords);
  localparam int unsigned RamWords = NumChannels << WordW;
  localparam int unsigned PaddedW = EntryWords * RamW;
  localparam logic [WordW-1:0] LastWord = WordW'(EntryWords - 1);

  typedef enum logic [2:0] {
    LOOPS_IDLE,
    LOOPS_FETCH,
    LOOPS_READ,
    LOOPS_LOAD,
    LOOPS_RUN
  } loops_phase_e;

  loops_phase_e phase_q;
  logic restarted_q;
  logic [WordW-1:0] start_word_q;
  logic [WordW-1:0] fetch_word_q;
  logic [WordW-1:0] back_word_q;
  logic back_busy_q;
  logic capture_q;
  logic [WordW-1:0] capture_word_q;
  logic update_pending_q;
  logic status_pending_q;
  logic update_time_valid_q;
  trk_interval_t interval_q;
  logic [PaddedW-1:0] fetched_q;
  logic [StampW-1:0] stamp_q;
  logic [StampW-1:0] update_time_q;

  logic core_start;
  logic core_busy;
  logic core_done;
  trk_update_t core_update;
  trk_loop_status_t core_status;
  logic core_state_write;
  trk_loop_chan_t core_state;

  logic interval_take;
  logic start_write;
  logic start_take;
  logic fetch;
  logic back_keep;
  logic write_back;
  logic current_tag;
  logic stale;
  loop_entry_t start_entry;
  logic [EntryWords-1:0][RamW-1:0] start_words;
  logic [EntryWords-1:0][RamW-1:0] back_words;
  loop_entry_t entry;
  logic ram_req;
  logic ram_we;
  logic [ChannelW-1:0] ram_channel;
  logic [WordW-1:0] ram_word;
  logic [RamW-1:0] ram_wdata;
  logic [RamW-1:0] ram_rdata;

  // Settings kept from a start
  always_comb begin
    start_entry = '0;
    start_entry.tag = chan_start_i.tag;
    start_entry.cfg = '{
        profile_pull_in: chan_start_i.cfg.profile_pull_in,
        profile_track: chan_start_i.cfg.profile_track,
        epoch_ms: chan_start_i.cfg.epoch_ms,
        bump_on: chan_start_i.cfg.boc && chan_start_i.cfg.bump_count != '0,
        bump_window: chan_start_i.cfg.bump_window,
        bump_count: chan_start_i.cfg.bump_count,
        aid_ratio: chan_start_i.cfg.aid_ratio,
        carr_word: chan_start_i.cfg.carr_word,
        code_word: chan_start_i.cfg.code_word
    };
  end

  // Tag checks
  assign current_tag = interval_q.tag == tags_i[interval_q.channel];
  assign stale = restarted_q || !current_tag || interval_q.tag != entry.tag;

  assign start_words = PaddedW'(start_entry);
  assign back_words = PaddedW'(entry);

  // RAM port. A write-back takes the four cycles from done on and makes a
  // start that it interrupts begin again at its first word. A fetch, once
  // begun, keeps the port, so a start never lands between its words.
  assign back_keep = phase_q == LOOPS_RUN && core_done && !restarted_q && current_tag;
  assign write_back = back_keep || back_busy_q;
  assign start_write = chan_start_valid_i && !write_back && fetch_word_q == '0;
  assign chan_start_ready_o = !write_back && fetch_word_q == '0 && start_word_q == LastWord;
  assign start_take = chan_start_valid_i && chan_start_ready_o;
  assign fetch = phase_q == LOOPS_FETCH && !write_back
      && (fetch_word_q != '0 || !chan_start_valid_i);

  assign ram_req = write_back || start_write || fetch;
  assign ram_we = write_back || start_write;
  always_comb begin
    if (write_back) begin
      ram_channel = core_update.channel;
      ram_word = back_word_q;
      ram_wdata = back_words[back_word_q];
    end else if (start_write) begin
      ram_channel = chan_start_i.channel;
      ram_word = start_word_q;
      ram_wdata = start_words[start_word_q];
    end else begin
      ram_channel = interval_q.channel;
      ram_word = fetch_word_q;
      ram_wdata = '0;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    mrj_ram_sp #(
        .Words(RamWords),
        .Width(BankW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i ({ram_channel, ram_word}),
        .wdata_i(ram_wdata[bank*BankW+:BankW]),
        .rdata_o(ram_rdata[bank*BankW+:BankW])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_word_q <= '0;
      fetch_word_q <= '0;
      back_word_q <= '0;
      back_busy_q <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      if (write_back || !chan_start_valid_i) begin
        start_word_q <= '0;
      end else if (start_write) begin
        start_word_q <= (start_word_q == LastWord) ? '0 : start_word_q + 1'b1;
      end

      if (fetch) begin
        fetch_word_q <= (fetch_word_q == LastWord) ? '0 : fetch_word_q + 1'b1;
      end

      if (write_back) begin
        back_word_q <= (back_word_q == LastWord) ? '0 : back_word_q + 1'b1;
        back_busy_q <= back_word_q != LastWord;
      end

      capture_q <= fetch;
    end
  end

  // Fetched entry, also the core's loop state
  always_ff @(posedge clk_i) begin
    if (fetch) begin
      capture_word_q <= fetch_word_q;
    end
    if (capture_q) begin
      fetched_q[capture_word_q*RamW+:RamW] <= ram_rdata;
    end else if (core_state_write) begin
      fetched_q[StateW-1:0] <= core_state;
    end
  end

  assign entry = loop_entry_t'(fetched_q[EntryW-1:0]);

  if (PaddedW > EntryW) begin : g_spare
    logic [PaddedW-EntryW-1:0] unused_spare;
    assign unused_spare = fetched_q[PaddedW-1:EntryW];
  end

  // Interval intake and core start
  assign interval_ready_o = phase_q == LOOPS_IDLE || (phase_q == LOOPS_RUN && core_done);
  assign interval_take = interval_valid_i && interval_ready_o;
  assign core_start = phase_q == LOOPS_LOAD && !stale && !update_pending_q && !status_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= LOOPS_IDLE;
      restarted_q <= 1'b0;
    end else begin
      unique case (phase_q)
        LOOPS_IDLE: begin
          if (interval_take) begin
            phase_q <= LOOPS_FETCH;
          end
        end
        LOOPS_FETCH: begin
          if (fetch && fetch_word_q == LastWord) begin
            phase_q <= LOOPS_READ;
          end
        end
        LOOPS_READ: phase_q <= LOOPS_LOAD;
        LOOPS_LOAD: begin
          if (stale) begin
            phase_q <= LOOPS_IDLE;
          end else if (core_start) begin
            phase_q <= LOOPS_RUN;
          end
        end
        default: begin
          if (core_done) begin
            phase_q <= interval_take ? LOOPS_FETCH : LOOPS_IDLE;
          end
        end
      endcase

      // A start of the held channel after its fetch leaves the RAM with the
      // new run, so we must not start the core on, or write back, the old one.
      if (interval_take) begin
        restarted_q <= 1'b0;
      end else if (start_take && phase_q != LOOPS_IDLE
                   && chan_start_i.channel == interval_q.channel) begin
        restarted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (interval_take) begin
      interval_q <= interval_i;
    end
    if (core_done) begin
      stamp_q <= interval_q.stamp;
    end
  end

  mrj_trk_loops_core u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (core_start),
      .interval_i   (interval_q),
      .state_i      (entry.state),
      .cfg_i        (entry.cfg),
      .profiles_i   (profiles_i),
      .lock_cfg_i   (lock_cfg_i),
      .busy_o       (core_busy),
      .done_o       (core_done),
      .update_o     (core_update),
      .status_o     (core_status),
      .state_write_o(core_state_write),
      .state_o      (core_state)
  );

  // Update and status, held in the core until the next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_pending_q <= 1'b0;
      status_pending_q <= 1'b0;
      update_time_valid_q <= 1'b0;
    end else begin
      update_pending_q <= core_done || (update_pending_q && !update_ready_i);
      status_pending_q <= core_done || (status_pending_q && !status_ready_i);
      update_time_valid_q <= update_valid_o && update_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_o && update_ready_i) begin
      update_time_q <= cycle_i - stamp_q;
    end
  end

  assign update_valid_o = update_pending_q;
  assign update_o = core_update;

  assign status_valid_o = status_pending_q;
  assign status_o = core_status;

  assign update_time_valid_o = update_time_valid_q;
  assign update_time_o = update_time_q;

  // Handshakes
  `MRJ_ASSERT_KNOWN(IntervalValidKnown, interval_valid_i)
  `MRJ_ASSERT_KNOWN(StartValidKnown, chan_start_valid_i)
  `MRJ_ASSERT_KNOWN(UpdateReadyKnown, update_ready_i)
  `MRJ_ASSERT_KNOWN(StatusReadyKnown, status_ready_i)
  `MRJ_ASSERT(IntervalKnown, interval_valid_i |-> !$isunknown(interval_i))
  `MRJ_ASSERT(StartKnown, chan_start_valid_i |-> !$isunknown(chan_start_i))
  `MRJ_ASSERT_STABLE(IntervalHeld, interval_valid_i, interval_ready_o, interval_i)
  `MRJ_ASSERT_STABLE(StartHeld, chan_start_valid_i, chan_start_ready_o, chan_start_i)
  `MRJ_ASSERT_STABLE(UpdateHeld, update_valid_o, update_ready_i, update_o)
  `MRJ_ASSERT_STABLE(StatusHeld, status_valid_o, status_ready_i, status_o)
  `MRJ_ASSERT(UpdateKnown, update_valid_o |-> !$isunknown(update_o))
  `MRJ_ASSERT(StatusKnown, status_valid_o |-> !$isunknown(status_o))
  `MRJ_ASSERT(UpdateTimeKnown, update_time_valid_o |-> !$isunknown(update_time_o))

  // Invariants
  `MRJ_ASSERT(OneRamUser, $onehot0({write_back, start_write, fetch}))
  `MRJ_ASSERT(StateWriteInRun, core_state_write |-> phase_q == LOOPS_RUN || core_start)
  `MRJ_ASSERT(NoCaptureInRun, capture_q |-> phase_q != LOOPS_RUN)
  `MRJ_ASSERT(CoreRunsInRun, core_busy |-> phase_q == LOOPS_RUN)
  `MRJ_ASSERT(DoneInRun, core_done |-> phase_q == LOOPS_RUN)
  `MRJ_ASSERT(StartWithOutputsFree, core_start |-> !update_valid_o && !status_valid_o)
  `MRJ_ASSERT(
      UpdateOfInterval,
      core_done |-> core_update.channel == interval_q.channel && core_update.tag == interval_q.tag)
  `MRJ_ASSERT(IntervalChannelInRange, interval_valid_i |-> 32'(interval_i.channel) < NumChannels)
  `MRJ_ASSERT(StartChannelInRange, chan_start_valid_i |-> 32'(chan_start_i.channel) < NumChannels)

  `MRJ_COVER(StaleIntervalDropped, phase_q == LOOPS_LOAD && stale)
  `MRJ_COVER(
      RestartDuringUpdate,
      phase_q == LOOPS_RUN && core_busy && start_take && chan_start_i.channel == interval_q.channel)
  `MRJ_COVER(WriteBackSkipped, phase_q == LOOPS_RUN && core_done && !write_back)
  `MRJ_COVER(IntervalTakenAtDone, core_done && interval_take)
  `MRJ_COVER(UpdateBackpressure, update_valid_o && !update_ready_i)
  `MRJ_COVER(StartDelaysFetch, phase_q == LOOPS_FETCH && fetch_word_q == '0 && start_write)
  `MRJ_COVER(StartInterrupted, write_back && chan_start_valid_i && start_word_q != '0)

`ifdef MRJ_ASSERTIONS_ON
  // A start waits for at most a fetch, a write-back and its own words
  localparam int unsigned StartWaitMax = 4 * EntryWords;
  int unsigned start_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 0;
    end else begin
      start_wait_q <= (chan_start_valid_i && !chan_start_ready_o) ? start_wait_q + 1 : 0;
    end
  end
  `MRJ_ASSERT(StartTakenSoon, start_wait_q <= StartWaitMax)
`endif

endmodule
