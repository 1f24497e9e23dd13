// Epoch records of one channel through sync's record RAM and epoch queue

`include "mrj_formal.svh"

module mrj_trk_record_checks
  import mrj_trk_pkg::*;
#(
    parameter trk_record_t RecordMask = '1
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic             [             ChannelW-1:0] watch_i,
    input logic                                         record_valid_i,
    input logic                                         record_ready_i,
    input trk_record_t                                  record_i,
    input logic                                         start_valid_i,
    input logic                                         start_ready_i,
    input trk_chan_start_t                              start_i,
    input logic                                         interval_valid_i,
    input trk_interval_t                                interval_i,
    input logic                                         data_valid_i,
    input trk_data_word_t                               data_i,
    input logic                                         status_valid_i,
    input logic                                         status_ready_i,
    input trk_sync_status_t                             status_i,
    input logic                                         read_i,
    input logic                                         check_i,
    input logic                                         leave_i,
    input logic                                         busy_i,
    input logic                                         sending_i,
    input logic             [             ChannelW-1:0] channel_i,
    input trk_record_t                                  work_record_i,
    input logic                                         state_write_i,
    input logic             [             ChannelW-1:0] state_channel_i,
    input logic             [          NumChannels-1:0] pending_i,
    input logic             [$clog2(NumChannels+1)-1:0] queue_count_i,
    input logic                                         queue_pop_i,
    input logic             [             ChannelW-1:0] queue_channel_i
);

  // Handshakes of the watched channel
  logic record_take;
  logic start_take;
  logic reading;
  logic working;

  assign record_take = record_valid_i && record_ready_i && record_i.channel == watch_i;
  assign start_take  = start_valid_i && start_ready_i && start_i.channel == watch_i;
  assign reading     = read_i && channel_i == watch_i;
  assign working     = channel_i == watch_i;

  // The run, and the record that waits for sync
  logic started_q;
  logic [RunTagW-1:0] tag_q;
  logic held_q;
  trk_record_t held_record_q;
  trk_record_t taken_q;
  logic taken_valid_q;
  logic restarted_q;
  logic drop_q;
  logic due_q;
  logic reported_q;
  logic interval_q;
  logic run_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      tag_q         <= '0;
      held_q        <= 1'b0;
      taken_valid_q <= 1'b0;
      restarted_q   <= 1'b0;
      drop_q        <= 1'b0;
      due_q         <= 1'b0;
      reported_q    <= 1'b0;
      interval_q    <= 1'b0;
      run_seen_q    <= 1'b0;
    end else begin
      interval_q <= interval_valid_i;

      if (record_take && !held_q) begin
        held_q <= 1'b1;
      end
      if (record_take && record_i.tag == tag_q) begin
        run_seen_q <= 1'b1;
      end
      if (record_take && held_q && record_i.tag == tag_q) begin
        drop_q <= 1'b1;
      end

      if (reading) begin
        held_q        <= 1'b0;
        taken_valid_q <= 1'b1;
        restarted_q   <= 1'b0;
        drop_q        <= 1'b0;
        due_q         <= drop_q;
        reported_q    <= 1'b0;
      end

      if (status_valid_i && status_ready_i && status_i.channel == watch_i
          && status_i.ev_record_overrun) begin
        reported_q <= 1'b1;
      end

      if (leave_i && working) begin
        taken_valid_q <= 1'b0;
        due_q         <= 1'b0;
      end

      if (start_take) begin
        started_q   <= 1'b1;
        tag_q       <= start_i.tag;
        restarted_q <= 1'b1;
        run_seen_q  <= 1'b0;
        drop_q      <= 1'b0;
        due_q       <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_take && !held_q) begin
      held_record_q <= record_i;
    end
    if (reading) begin
      taken_q <= held_record_q;
    end
  end

  // Corr and ctrl. Corr makes a channel's records in run order, so once a
  // record of the current run has come, no record of an earlier one follows.
  `MRJ_ASSUME(RecordOfStarted,
              !rst_ni || !record_valid_i || record_i.channel != watch_i || started_q)
  `MRJ_ASSUME(
      RecordRunOrder,
      !rst_ni || !record_valid_i || record_i.channel != watch_i || !run_seen_q || record_i.tag == tag_q)
  `MRJ_ASSUME(
      StartNextTag,
      !rst_ni || !start_valid_i || start_i.channel != watch_i || start_i.tag == tag_q + 1'b1)

  // A record is in work from its read to the end of its sends
  `MRJ_PROVE(RecordInWork, !rst_ni || taken_valid_q == (working && busy_i))

  // Every record is taken once, as it was written
  `MRJ_PROVE(RecordHeld, !rst_ni || held_q == pending_i[watch_i])
  `MRJ_PROVE(RecordReadOnce, !rst_ni || !reading || held_q)
  `MRJ_PROVE(
      RecordIntact,
      !rst_ni || !(check_i && working && taken_valid_q) || (work_record_i & RecordMask) == (taken_q & RecordMask))

  // The queue holds every channel with a record waiting, except the one
  // being read
  logic [$clog2(NumChannels+1)-1:0] pending_count;

  always_comb begin
    pending_count = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      pending_count = pending_count + $bits(pending_count)'(pending_i[channel]);
    end
  end

  `MRJ_PROVE(QueueMatchesPending, !rst_ni || 32'(queue_count_i) + 32'(read_i) == 32'(pending_count))
  `MRJ_PROVE(PopOfPending, !rst_ni || !queue_pop_i || pending_i[queue_channel_i])

`ifndef MRJ_FORMAL_ORDER
`ifndef MRJ_FORMAL_STALE
  // A dropped record of the current run is reported with the next one taken
  `MRJ_PROVE(DropReported, !rst_ni || !(leave_i && working && due_q) || reported_q)
  `MRJ_PROVE(
      DropReportSent,
      !rst_ni || !(sending_i && working && due_q) || reported_q || (status_valid_i && status_i.channel == watch_i && status_i.ev_record_overrun))
`endif

`ifndef MRJ_FORMAL_DROP
  // A record of an old run changes nothing
  logic current;

  assign current = taken_valid_q && !restarted_q && work_record_i.tag == tag_q;

  `MRJ_PROVE(StaleNoState, !rst_ni || !(state_write_i && state_channel_i == watch_i) || current)
  `MRJ_PROVE(
      StaleNoInterval,
      !rst_ni || !(interval_valid_i && !interval_q && interval_i.channel == watch_i) || current || restarted_q)
  `MRJ_PROVE(StaleNoData,
             !rst_ni || !(data_valid_i && data_i.channel == watch_i) || current || restarted_q)

`endif
`endif

  `MRJ_REACH(RecordDropped, rst_ni && drop_q && reading)
  `MRJ_REACH(DropReportedReached, rst_ni && leave_i && working && due_q && reported_q)
  `MRJ_REACH(StaleRecordRead,
             rst_ni && check_i && working && taken_valid_q && work_record_i.tag != tag_q)
  `MRJ_REACH(IntervalAfterRecord,
             rst_ni && interval_valid_i && !interval_q && interval_i.channel == watch_i)

endmodule
