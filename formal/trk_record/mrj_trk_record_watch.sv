// Record checks of every channel, or of one held channel in a proof

module mrj_trk_record_watch
  import mrj_trk_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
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

`ifdef FORMAL
  // The proof watches one channel, chosen by the solver and held, so the
  // register has no reset and no initial value. It compares the tag, the low
  // bits of the epoch and one bit of every other field, because every bit of
  // a record takes the same path.
  localparam int unsigned Watched = 1;
  localparam trk_record_t RecordMask = '{
      channel: '1,
      tag: '1,
      epoch: EpochW'(3),
      stamp: StampW'(1),
      sums: {NumTaps{{CorrW'(1), CorrW'(1)}}}
  };
  logic [ChannelW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end
`else
  localparam int unsigned Watched = NumChannels;
  localparam trk_record_t RecordMask = '1;
`endif

  for (genvar index = 0; index < Watched; index++) begin : g_watch
    logic [ChannelW-1:0] watch;

`ifdef FORMAL
    assign watch = watch_q;
`else
    assign watch = ChannelW'(index);
`endif

    mrj_trk_record_checks #(
        .RecordMask(RecordMask)
    ) u_checks (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .watch_i         (watch),
        .record_valid_i  (record_valid_i),
        .record_ready_i  (record_ready_i),
        .record_i        (record_i),
        .start_valid_i   (start_valid_i),
        .start_ready_i   (start_ready_i),
        .start_i         (start_i),
        .interval_valid_i(interval_valid_i),
        .interval_i      (interval_i),
        .data_valid_i    (data_valid_i),
        .data_i          (data_i),
        .status_valid_i  (status_valid_i),
        .status_ready_i  (status_ready_i),
        .status_i        (status_i),
        .read_i          (read_i),
        .check_i         (check_i),
        .leave_i         (leave_i),
        .busy_i          (busy_i),
        .sending_i       (sending_i),
        .channel_i       (channel_i),
        .work_record_i   (work_record_i),
        .state_write_i   (state_write_i),
        .state_channel_i (state_channel_i),
        .pending_i       (pending_i),
        .queue_count_i   (queue_count_i),
        .queue_pop_i     (queue_pop_i),
        .queue_channel_i (queue_channel_i)
    );
  end

endmodule
