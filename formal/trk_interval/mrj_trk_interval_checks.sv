// Intervals of one channel in the loops: a stale one changes no loop state

`include "mrj_formal.svh"

module mrj_trk_interval_checks
  import mrj_trk_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic            [ChannelW-1:0] watch_i,
    input logic                           start_valid_i,
    input logic                           start_ready_i,
    input trk_chan_start_t                start_i,
    input logic                           interval_valid_i,
    input logic                           interval_ready_i,
    input trk_interval_t                  interval_i,
    input logic                           core_start_i,
    input logic                           write_back_i,
    input logic            [ChannelW-1:0] write_channel_i
);

  logic start_take;
  logic interval_take;

  assign start_take    = start_valid_i && start_ready_i && start_i.channel == watch_i;
  assign interval_take = interval_valid_i && interval_ready_i;

  // The run of the watched channel, and the interval the loops hold
  logic started_q;
  logic [RunTagW-1:0] tag_q;
  logic held_q;
  logic [RunTagW-1:0] held_tag_q;
  logic restarted_q;
  logic writing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      tag_q       <= '0;
      held_q      <= 1'b0;
      held_tag_q  <= '0;
      restarted_q <= 1'b0;
      writing_q   <= 1'b0;
    end else begin
      writing_q <= write_back_i;
      if (interval_take) begin
        held_q      <= interval_i.channel == watch_i;
        held_tag_q  <= interval_i.tag;
        restarted_q <= 1'b0;
      end
      if (start_take) begin
        started_q   <= 1'b1;
        tag_q       <= start_i.tag;
        restarted_q <= !interval_take;
      end
    end
  end

  // Sync sends intervals only of runs that the loops have started, and ctrl
  // counts the tag up at every start
  `MRJ_ASSUME(
      IntervalOfStarted,
      !rst_ni || !interval_valid_i || interval_i.channel != watch_i || (started_q && interval_i.tag != tag_q + 1'b1))
  `MRJ_ASSUME(
      StartNextTag,
      !rst_ni || !start_valid_i || start_i.channel != watch_i || start_i.tag == tag_q + 1'b1)

  logic current;

  assign current = held_q && held_tag_q == tag_q && !restarted_q;

  // Only an interval of the current run starts the core or writes the state
  `MRJ_PROVE(StaleNoCore, !rst_ni || !(core_start_i && held_q) || current)
  `MRJ_PROVE(StaleNoWriteBack,
             !rst_ni || !(write_back_i && !writing_q && write_channel_i == watch_i) || current)

  `MRJ_REACH(StaleIntervalTaken,
             rst_ni && interval_take && interval_i.channel == watch_i && interval_i.tag != tag_q)
  `MRJ_REACH(RestartInFlight, rst_ni && start_take && held_q)
  `MRJ_REACH(CurrentWriteBack, rst_ni && write_back_i && !writing_q && current)

endmodule
