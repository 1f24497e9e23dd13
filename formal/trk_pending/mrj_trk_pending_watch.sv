// Pending-entry checks of every channel, or of one held channel in a proof

module mrj_trk_pending_watch
  import mrj_trk_pkg::*;
#(
    parameter int unsigned EntryW = 8
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input logic              [           NumChannels-1:0][RunTagW-1:0] tags_i,
    input logic                                                        start_valid_i,
    input logic                                                        start_ready_i,
    input trk_chan_start_t                                             start_i,
    input logic                                                        update_valid_i,
    input logic                                                        update_ready_i,
    input trk_update_t                                                 update_i,
    input logic              [                EntryW-1:0]              update_entry_i,
    input trk_state_access_t                                           access_i,
    input logic                                                        fetch_slot_i,
    input logic                                                        load_i,
    input logic                                                        load_slot_i,
    input logic                                                        clock_slot_i,
    input logic                                                        cut_i,
    input logic              [              ChannelW-1:0]              seen_channel_i,
    input logic                                                        seen_valid_i,
    input logic              [       CarrW+CodeWordW-1:0]              lane_words_i,
    input logic              [EntryW-CarrW-CodeWordW-1:0]              seen_rest_i,
    input logic                                                        pend_write_i,
    input logic              [              ChannelW-1:0]              pend_channel_i
);

`ifdef FORMAL
  // The proof watches one channel, chosen by the solver and held, so the
  // register has no reset and no initial value. It compares the step, the
  // loop state and one bit of every other field, because every bit of the
  // entry takes the same path.
  localparam int unsigned Watched = 1;
  localparam logic [EntryW-1:0] EntryMask = EntryW'({
    CarrW'(1), CodeWordW'(1), 2'b11, 1'b1, Cn0W'(1)
  });
  logic [ChannelW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end
`else
  localparam int unsigned Watched = NumChannels;
  localparam logic [EntryW-1:0] EntryMask = '1;
`endif

  // The lanes take the words in the cycle before the cut, and the rest of the
  // entry is kept in seen_q
  logic [CarrW+CodeWordW-1:0] lane_words_q;
  logic [EntryW-1:0] seen_entry;

  always_ff @(posedge clk_i) begin
    lane_words_q <= lane_words_i;
  end

  assign seen_entry = {lane_words_q, seen_rest_i};

  for (genvar index = 0; index < Watched; index++) begin : g_watch
    logic [ChannelW-1:0] watch;

`ifdef FORMAL
    assign watch = watch_q;
`else
    assign watch = ChannelW'(index);
`endif

    mrj_trk_pending_checks #(
        .EntryW   (EntryW),
        .EntryMask(EntryMask)
    ) u_checks (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .watch_i       (watch),
        .tags_i        (tags_i),
        .start_valid_i (start_valid_i),
        .start_ready_i (start_ready_i),
        .start_i       (start_i),
        .update_valid_i(update_valid_i),
        .update_ready_i(update_ready_i),
        .update_i      (update_i),
        .update_entry_i(update_entry_i),
        .access_i      (access_i),
        .fetch_slot_i  (fetch_slot_i),
        .load_i        (load_i),
        .load_slot_i   (load_slot_i),
        .clock_slot_i  (clock_slot_i),
        .cut_i         (cut_i),
        .seen_channel_i(seen_channel_i),
        .seen_valid_i  (seen_valid_i),
        .seen_entry_i  (seen_entry),
        .pend_write_i  (pend_write_i),
        .pend_channel_i(pend_channel_i)
    );
  end

endmodule
