// Pending loop updates of one channel in corr

`include "mrj_formal.svh"

module mrj_trk_pending_checks
  import mrj_trk_pkg::*;
#(
    parameter int unsigned EntryW = 8,
    parameter logic [EntryW-1:0] EntryMask = '1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic              [   ChannelW-1:0]              watch_i,
    input logic              [NumChannels-1:0][RunTagW-1:0] tags_i,
    input logic                                             start_valid_i,
    input logic                                             start_ready_i,
    input trk_chan_start_t                                  start_i,
    input logic                                             update_valid_i,
    input logic                                             update_ready_i,
    input trk_update_t                                      update_i,
    input logic              [     EntryW-1:0]              update_entry_i,
    input trk_state_access_t                                access_i,
    input logic                                             fetch_slot_i,
    input logic                                             load_i,
    input logic                                             load_slot_i,
    input logic                                             clock_slot_i,
    input logic                                             cut_i,
    input logic              [   ChannelW-1:0]              seen_channel_i,
    input logic                                             seen_valid_i,
    input logic              [     EntryW-1:0]              seen_entry_i,
    input logic                                             pend_write_i,
    input logic              [   ChannelW-1:0]              pend_channel_i
);

  // The run of the watched channel, as the starts left it
  logic [RunTagW-1:0] tag_q;
  logic start_take;
  logic update_take;
  logic update_current;

  assign start_take = start_valid_i && start_ready_i && start_i.channel == watch_i;
  assign update_take = update_valid_i && update_ready_i && update_i.channel == watch_i;
  assign update_current = update_take && update_i.tag == tag_q && update_i.tag == tags_i[watch_i];

  // Slots loaded since their last fetch
  logic [1:0] loaded_q;
  logic seen_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q      <= '0;
      seen_loaded_q <= 1'b0;
    end else begin
      if (access_i.fetch) begin
        loaded_q[fetch_slot_i] <= 1'b0;
      end
      if (load_i) begin
        loaded_q[load_slot_i] <= 1'b1;
      end
      seen_loaded_q <= loaded_q[clock_slot_i];
    end
  end

  // The pending entry as the specification keeps it. A cut applies and clears
  // what the lanes read in the cycle before, and a write in that cycle or in
  // the cycle of the cut stays for the next cut.
  logic pending_q;
  logic [EntryW-1:0] entry_q;
  logic seen_pending_q;
  logic [EntryW-1:0] seen_entry_q;
  logic write_q;
  logic applied;

  assign applied = cut_i && seen_channel_i == watch_i && seen_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q          <= '0;
      pending_q      <= 1'b0;
      seen_pending_q <= 1'b0;
      write_q        <= 1'b0;
    end else begin
      seen_pending_q <= pending_q;
      write_q        <= update_current;
      if (applied && !write_q) begin
        pending_q <= 1'b0;
      end
      if (update_current) begin
        pending_q <= 1'b1;
      end
      if (start_take) begin
        tag_q     <= start_i.tag;
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    seen_entry_q <= entry_q;
    if (update_current) begin
      entry_q <= update_entry_i;
    end
  end

  // The lanes cut only in a loaded slot
  `MRJ_ASSUME(CutOfLoadedSlot, !rst_ni || !cut_i || seen_loaded_q)

  // Every cut sees exactly the pending entry, so an update is applied once
  // and no write-back or fetch loses it
  `MRJ_PROVE(CutSeesPending,
             !rst_ni || !(cut_i && seen_channel_i == watch_i) || seen_valid_i == seen_pending_q)
  `MRJ_PROVE(
      CutSeesEntry,
      !rst_ni || !(cut_i && seen_channel_i == watch_i && seen_pending_q) || (seen_entry_i & EntryMask) == (seen_entry_q & EntryMask))

  // An update of another run changes no pending entry
  `MRJ_PROVE(StaleUpdateDropped,
             !rst_ni || !(pend_write_i && pend_channel_i == watch_i) || update_current)

  // Updates written between a fetch and a write-back of the channel
  logic fetched_q;
  logic inside_q;
  logic written_back_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q      <= 1'b0;
      inside_q       <= 1'b0;
      written_back_q <= 1'b0;
    end else begin
      if (access_i.fetch && access_i.fetch_channel == watch_i) begin
        fetched_q <= 1'b1;
      end
      if (access_i.write && access_i.write_channel == watch_i) begin
        fetched_q <= 1'b0;
        if (pending_q) begin
          written_back_q <= 1'b1;
        end
      end
      if (update_current && fetched_q) begin
        inside_q <= 1'b1;
      end
      if (applied) begin
        inside_q       <= 1'b0;
        written_back_q <= 1'b0;
      end
    end
  end

  `MRJ_REACH(AppliedAfterWriteBack, rst_ni && applied && written_back_q)
  `MRJ_REACH(AppliedFromFetchWindow, rst_ni && applied && inside_q)
  `MRJ_REACH(WriteWinsOverClear, rst_ni && applied && write_q)
  `MRJ_REACH(StaleUpdate, rst_ni && update_take && !update_current)

endmodule
