// Tracking correlator with its lanes cut, free visits, words and loop writes

`include "mrj_formal.svh"

module mrj_formal_trk_corr
  import mrj_trk_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input trk_rate_e                                       rate_i,
    input logic             [     StampW-1:0]              cycle_i,
    input logic             [NumChannels-1:0][RunTagW-1:0] tags_i,
    input logic                                            start_valid_i,
    input trk_chan_start_t                                 start_i,
    input logic                                            fetch_i,
    input logic             [   ChannelW-1:0]              fetch_channel_i,
    input logic                                            write_i,
    input logic             [   ChannelW-1:0]              write_channel_i,
    input trk_visit_t                                      visit_i,
    input logic                                            word_valid_i,
    input trk_lane_word_t                                  word_i,
    input trk_chip_window_t                                window_i,
    input logic                                            update_valid_i,
    input trk_update_t                                     update_i,
    input logic                                            record_ready_i,
    input logic                                            status_ready_i
);

  `MRJ_RESET_FIRST

  // Ctrl and the loops hold an offer until it is taken
  logic start_ready;
  logic update_ready;
  logic start_valid_q;
  logic start_ready_q;
  trk_chan_start_t start_q;
  logic update_valid_q;
  logic update_ready_q;
  trk_update_t update_q;
  trk_rate_e rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q  <= 1'b0;
      start_ready_q  <= 1'b0;
      update_valid_q <= 1'b0;
      update_ready_q <= 1'b0;
    end else begin
      start_valid_q  <= start_valid_i;
      start_ready_q  <= start_ready;
      update_valid_q <= update_valid_i;
      update_ready_q <= update_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    start_q  <= start_i;
    update_q <= update_i;
    rate_q   <= rate_i;
  end

  `MRJ_ASSUME(
      StartHeld,
      !rst_ni || !(start_valid_q && !start_ready_q) || (start_valid_i && start_i == start_q))
  `MRJ_ASSUME(
      UpdateHeld,
      !rst_ni || !(update_valid_q && !update_ready_q) || (update_valid_i && update_i == update_q))
  `MRJ_ASSUME(RateFixed, formal_first_q || rate_i == rate_q)

  // Seq: a fetch only into a free slot, never with a write-back, and a visit's
  // first word only after its fetch has loaded the slot
  trk_state_access_t access;
  trk_visit_t visit;
  logic first_word;

  assign access = '{
          fetch: fetch_i,
          fetch_channel: fetch_channel_i,
          write: write_i,
          write_channel: write_channel_i
      };
  assign visit = '{
          channel: fetch_channel_i,
          tag: visit_i.tag,
          first: visit_i.first,
          first_sample: visit_i.first_sample,
          tic: visit_i.tic,
          last: visit_i.last
      };
  assign first_word = word_valid_i && word_i.first;

  `MRJ_ASSUME(FetchNotWithWrite, !(fetch_i && write_i))
  `MRJ_ASSUME(FetchSlotFree, !rst_ni || !fetch_i || u_corr.fetched_q < 2'd2)
  `MRJ_ASSUME(
      FirstWordLoaded,
      !rst_ni || !first_word || (u_corr.fetched_q != '0 && !(u_corr.load_q && u_corr.load_slot_q == u_corr.lane_slot_q)))

  // Unit under proof. The lane datapath is cut by the script, so its outputs
  // are free.
  logic cut;
  logic code_start;
  logic code_end;
  logic step_valid;
  logic [ChipStepW-1:0] step;
  logic record_valid;
  trk_record_t record;
  logic status_valid;
  trk_corr_status_t status;
  logic meas_valid;
  logic [ChannelW-1:0] meas_channel;
  trk_meas_t meas;

  mrj_trk_corr u_corr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rate_i            (rate_i),
      .cycle_i           (cycle_i),
      .tags_i            (tags_i),
      .chan_start_valid_i(start_valid_i),
      .chan_start_ready_o(start_ready),
      .chan_start_i      (start_i),
      .visit_valid_i     (fetch_i),
      .visit_ready_o     (),
      .visit_i           (visit),
      .access_i          (access),
      .word_valid_i      (word_valid_i),
      .word_i            (word_i),
      .cut_o             (cut),
      .code_start_o      (code_start),
      .code_end_o        (code_end),
      .step_valid_o      (step_valid),
      .step_o            (step),
      .window_i          (window_i),
      .update_valid_i    (update_valid_i),
      .update_ready_o    (update_ready),
      .update_i          (update_i),
      .record_valid_o    (record_valid),
      .record_ready_i    (record_ready_i),
      .record_o          (record),
      .status_valid_o    (status_valid),
      .status_ready_i    (status_ready_i),
      .status_o          (status),
      .meas_valid_o      (meas_valid),
      .meas_channel_o    (meas_channel),
      .meas_o            (meas)
  );

  // Helper invariants for the induction: the model of the checker against the
  // valid bits, the pending RAM, its read register and the two slots
  localparam int unsigned EntryW = EpochW + CarrW + CodeWordW + $bits(
      trk_step_e
  ) + $bits(
      trk_loop_state_e
  ) + Cn0W;
  localparam int unsigned Banks = (EntryW + 63) / 64;

  logic [ChannelW-1:0] watch;
  logic [EntryW-1:0] mask;
  logic model_pending;
  logic [EntryW-1:0] model_entry;
  logic [Banks*64-1:0] stored;
  logic [Banks*64-1:0] read_out;

  assign watch = u_corr.u_pending_watch.watch_q;
  assign mask = u_corr.u_pending_watch.EntryMask;
  assign model_pending = u_corr.u_pending_watch.g_watch[0].u_checks.pending_q;
  assign model_entry = u_corr.u_pending_watch.g_watch[0].u_checks.entry_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign stored[bank*64+:64] =
        u_corr.u_pend_ram.g_bank[bank].u_ram.g_masked.u_ram.g_flops.mem_q[watch];
    assign read_out[bank*64+:64] =
        u_corr.u_pend_ram.g_bank[bank].u_ram.g_masked.u_ram.g_flops.rdata_q;
  end

  `MRJ_PROVE(HelpTag,
             !rst_ni || u_corr.u_pending_watch.g_watch[0].u_checks.tag_q == u_corr.run_tag_q[watch])
  `MRJ_PROVE(HelpValid, !rst_ni || model_pending == u_corr.pend_valid_q[watch])
  `MRJ_PROVE(
      HelpWrite,
      !rst_ni || u_corr.u_pending_watch.g_watch[0].u_checks.write_q == (u_corr.write_q.valid && u_corr.write_q.channel == watch))
  `MRJ_PROVE(
      HelpSeen,
      !rst_ni || u_corr.seen_q.channel != watch || (u_corr.seen_q.valid == u_corr.u_pending_watch.g_watch[0].u_checks.seen_pending_q && (!u_corr.seen_q.valid || !u_corr.u_pending_watch.g_watch[0].u_checks.seen_loaded_q || (u_corr.u_pending_watch.seen_entry & mask) == (u_corr.u_pending_watch.g_watch[0].u_checks.seen_entry_q & mask))))
  `MRJ_PROVE(HelpStored,
             !rst_ni || !model_pending || (stored[EntryW-1:0] & mask) == (model_entry & mask))
  `MRJ_PROVE(
      HelpReadOut,
      !rst_ni || !(u_corr.load_q && model_pending && u_corr.slot_q[u_corr.load_slot_q].channel == watch) || (read_out[EntryW-1:0] & mask) == (model_entry & mask))

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    `MRJ_PROVE(HelpSlot,
               !rst_ni || !(model_pending && u_corr.slot_q[slot].channel == watch &&
                                      u_corr.u_pending_watch.g_watch[0].u_checks.loaded_q[slot]) ||
                         ({u_corr.slot_q[slot].pend.carr_word, u_corr.slot_q[slot].pend.code_word,
                           u_corr.slot_q[slot].pend.step, u_corr.slot_q[slot].pend.loop_state,
                           u_corr.slot_q[slot].pend.cn0} & mask) == (model_entry & mask))
  end

  logic unused_outputs;
  assign unused_outputs = ^{cut, code_start, code_end, step_valid, step, record_valid, record,
                            status_valid, status, meas_valid, meas_channel, meas};

endmodule
