// Tracking sync unit with free records, starts, tags and backpressure

`include "mrj_formal.svh"

module mrj_formal_trk_sync
  import mrj_trk_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic            [NumChannels-1:0][RunTagW-1:0] tags_i,
    input logic                                           start_valid_i,
    input trk_chan_start_t                                start_i,
    input logic                                           record_valid_i,
    input trk_record_t                                    record_i,
    input logic                                           interval_ready_i,
    input logic                                           status_ready_i
);

  `MRJ_RESET_FIRST

  logic start_ready;
  logic record_ready;
  logic start_valid_q;
  logic start_ready_q;
  trk_chan_start_t start_q;
  logic record_valid_q;
  logic record_ready_q;
  trk_record_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q  <= 1'b0;
      start_ready_q  <= 1'b0;
      record_valid_q <= 1'b0;
      record_ready_q <= 1'b0;
    end else begin
      start_valid_q  <= start_valid_i;
      start_ready_q  <= start_ready;
      record_valid_q <= record_valid_i;
      record_ready_q <= record_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    start_q  <= start_i;
    record_q <= record_i;
  end

  // Ctrl and corr hold an offer until it is taken
  `MRJ_ASSUME(
      StartHeld,
      !rst_ni || !(start_valid_q && !start_ready_q) || (start_valid_i && start_i == start_q))
  `MRJ_ASSUME(
      RecordHeld,
      !rst_ni || !(record_valid_q && !record_ready_q) || (record_valid_i && record_i == record_q))

  // The matcher's result is ready before the channel's next record reaches
  // the head of the queue, as sync's own assertion SearchInTime states. The
  // step sequence leaves idle without a pop otherwise.
  `MRJ_ASSUME(SearchReady, !rst_ni || !(u_sync.queue_valid && u_sync.search_wait))

  // Unit under proof. The secondary matcher and the code RAM are cut by the
  // script, so their outputs are free.
  logic interval_valid;
  trk_interval_t interval;
  logic data_valid;
  trk_data_word_t data;
  logic status_valid;
  trk_sync_status_t status;
  logic code_ready;
  logic code_rvalid;
  logic [ApbDataW-1:0] code_rdata;

  mrj_trk_sync u_sync (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tags_i            (tags_i),
      .chan_start_valid_i(start_valid_i),
      .chan_start_ready_o(start_ready),
      .chan_start_i      (start_i),
      .record_valid_i    (record_valid_i),
      .record_ready_o    (record_ready),
      .record_i          (record_i),
      .interval_valid_o  (interval_valid),
      .interval_ready_i  (interval_ready_i),
      .interval_o        (interval),
      .data_valid_o      (data_valid),
      .data_o            (data),
      .status_valid_o    (status_valid),
      .status_ready_i    (status_ready_i),
      .status_o          (status),
      .code_valid_i      (1'b0),
      .code_ready_o      (code_ready),
      .code_i            ('0),
      .code_rvalid_o     (code_rvalid),
      .code_rdata_o      (code_rdata)
  );

  // Helper invariants for the induction: the queue holds distinct channels
  // with a record waiting, and the channel being read is not among them
  localparam int unsigned Depth = NumChannels;

  logic reading;
  logic [Depth-1:0][ChannelW-1:0] queued;
  logic [Depth-1:0] queued_valid;

  assign reading = u_sync.alive_q && !record_ready;

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      queued[index] = u_sync.u_queue.entries_q[ChannelW'(u_sync.u_queue.head_q+ChannelW'(index))];
      queued_valid[index] = 32'(index) < 32'(u_sync.u_queue.count_q);
    end
  end

  `MRJ_PROVE(
      HelpQueueTail,
      !rst_ni || (u_sync.u_queue.tail_q == ChannelW'(u_sync.u_queue.head_q + ChannelW'(u_sync.u_queue.count_q)) && 32'(u_sync.u_queue.count_q) <= Depth))
  `MRJ_PROVE(HelpReadPending, !rst_ni || !reading || u_sync.pending_q[u_sync.channel_q])

  for (genvar index = 0; index < Depth; index++) begin : g_help
    `MRJ_PROVE(HelpQueuePending, !rst_ni || !queued_valid[index] || u_sync.pending_q[queued[index]])
    `MRJ_PROVE(HelpReadNotQueued,
               !rst_ni || !(reading && queued_valid[index]) || queued[index] != u_sync.channel_q)
    for (genvar other = index + 1; other < Depth; other++) begin : g_other
      `MRJ_PROVE(HelpQueueDistinct,
                 !rst_ni || !queued_valid[other] || queued[index] != queued[other])
    end
  end

  // The record RAM holds the watched channel's waiting record, and its read
  // register the record being taken
  localparam int unsigned RecordW = $bits(trk_record_t);
  localparam int unsigned Banks = (RecordW + 63) / 64;

  logic [ChannelW-1:0] watch;
  logic [Banks*64-1:0] stored;
  logic [Banks*64-1:0] read_out;
  logic reading_q;

  assign watch = u_sync.u_record_watch.watch_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign stored[bank*64+:64] =
        u_sync.u_record_ram.g_bank[bank].u_ram.g_masked.u_ram.g_flops.mem_q[watch];
    assign read_out[bank*64+:64] =
        u_sync.u_record_ram.g_bank[bank].u_ram.g_masked.u_ram.g_flops.rdata_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
    end else begin
      reading_q <= reading && u_sync.channel_q == watch;
    end
  end

  `MRJ_PROVE(
      HelpStored,
      !rst_ni || !u_sync.u_record_watch.g_watch[0].u_checks.held_q || (trk_record_t'(stored[RecordW-1:0]) & u_sync.u_record_watch.RecordMask) == (u_sync.u_record_watch.g_watch[0].u_checks.held_record_q & u_sync.u_record_watch.RecordMask))
  `MRJ_PROVE(
      HelpReadOut,
      !rst_ni || !reading_q || (trk_record_t'(read_out[RecordW-1:0]) & u_sync.u_record_watch.RecordMask) == (u_sync.u_record_watch.g_watch[0].u_checks.taken_q & u_sync.u_record_watch.RecordMask))

`ifndef MRJ_FORMAL_ORDER
  // For the stale and drop checks: the state RAM holds the run's tag, and so do its
  // read register and the work word of a record of the current run
  localparam int unsigned StateW = $bits(trk_sync_chan_t);
  localparam int unsigned StateBanks = (StateW + 63) / 64;

  logic [StateBanks*64-1:0] state_stored;
  logic [StateBanks*64-1:0] state_read;
  logic [RunTagW-1:0] run_tag;
  logic started;
  logic restarted;
  logic in_work;
  logic loading_q;

  assign run_tag = u_sync.u_record_watch.g_watch[0].u_checks.tag_q;
  assign started = u_sync.u_record_watch.g_watch[0].u_checks.started_q;
  assign restarted = u_sync.u_record_watch.g_watch[0].u_checks.restarted_q;
  assign in_work = u_sync.u_record_watch.g_watch[0].u_checks.taken_valid_q &&
      u_sync.channel_q == watch;

  for (genvar bank = 0; bank < StateBanks; bank++) begin : g_state
    assign state_stored[bank*64+:64] =
        u_sync.u_state_ram.g_bank[bank].u_ram.g_masked.u_ram.g_flops.mem_q[watch];
    assign state_read[bank*64+:64] =
        u_sync.u_state_ram.g_bank[bank].u_ram.g_masked.u_ram.g_flops.rdata_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
    end else begin
      loading_q <= reading;
    end
  end

  `MRJ_PROVE(HelpStateTag, !rst_ni || !started || state_stored[StateW-1-:RunTagW] == run_tag)
  `MRJ_PROVE(
      HelpStateRead,
      !rst_ni || !(loading_q && u_sync.channel_q == watch && !restarted) || state_read[StateW-1-:RunTagW] == run_tag)
  `MRJ_PROVE(HelpWorkTag,
             !rst_ni || !(in_work && !loading_q && !restarted) || u_sync.work_q.cfg.tag == run_tag)
  `MRJ_PROVE(HelpKilled, !rst_ni || !in_work || u_sync.killed_q == restarted)
  `MRJ_PROVE(
      HelpStale,
      !rst_ni || !(in_work && !loading_q && !u_sync.u_record_watch.g_watch[0].u_checks.check_i && !u_sync.stale_q) || u_sync.record_q.tag == u_sync.work_q.cfg.tag)
  `MRJ_PROVE(HelpHeldStarted,
             !rst_ni || !u_sync.u_record_watch.g_watch[0].u_checks.held_q || started)
  `MRJ_PROVE(HelpReadStarted,
             !rst_ni || !(in_work || (reading && u_sync.channel_q == watch)) || started)
`endif

`ifdef MRJ_FORMAL_DROP
  // For the drop check: a drop of the current run waits in the overrun flags
  // until its channel's next read, and then in the seen flags
  logic drop;
  logic due;

  assign drop = u_sync.u_record_watch.g_watch[0].u_checks.drop_q;
  assign due  = u_sync.u_record_watch.g_watch[0].u_checks.due_q;

  `MRJ_PROVE(
      HelpDropFlag,
      !rst_ni || !drop || (u_sync.overrun_q[watch] && u_sync.overrun_tag_q[watch] == run_tag))
  `MRJ_PROVE(HelpDropRun, !rst_ni || !drop || u_sync.u_record_watch.g_watch[0].u_checks.run_seen_q)
  `MRJ_PROVE(HelpDropHeld, !rst_ni || !drop || u_sync.u_record_watch.g_watch[0].u_checks.held_q)
  `MRJ_PROVE(
      HelpDueSeen,
      !rst_ni || !due || (in_work && !restarted && u_sync.overrun_seen_q && u_sync.overrun_seen_tag_q == run_tag))
`endif

  logic unused_outputs;
  assign unused_outputs = ^{interval, data, status, data_valid, status_valid, interval_valid,
                            code_ready, code_rvalid, code_rdata};

endmodule
