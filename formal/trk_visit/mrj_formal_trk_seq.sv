// Tracking sequencer with free blocks, starts, stops, seeks and cut clocks

`include "mrj_formal.svh"

module mrj_formal_trk_seq
  import mrj_trk_pkg::*;
#(
    parameter bit Spaced = 1'b1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input trk_rate_e                      rate_i,
    input trk_block_t                     block_i,
    input trk_block_open_t                block_open_i,
    input logic                           start_valid_i,
    input trk_start_t                     start_i,
    input logic                           stop_valid_i,
    input logic            [ChannelW-1:0] stop_channel_i,
    input logic                           seek_done_valid_i,
    input trk_seek_done_t                 seek_done_i,
    input logic                           flush_i
);

  `MRJ_RESET_FIRST

  // Ctrl: a fixed rate, one command a cycle, and a start only of a stopped
  // channel that was not started in the cycle before
  trk_chan_state_e [NumChannels-1:0] state;
  trk_rate_e rate_q;

  always_ff @(posedge clk_i) begin
    rate_q <= rate_i;
  end

  `MRJ_ASSUME(RateFixed, formal_first_q || rate_i == rate_q)
  `MRJ_ASSUME(RateLegal, rate_i != trk_rate_e'(2'd3))
  `MRJ_ASSUME(OneCommand, !(start_valid_i && stop_valid_i))
  `MRJ_ASSUME(
      StartOfStopped,
      !start_valid_i || (state[start_i.channel] == CH_STOPPED && !(u_seq.start_valid_q && u_seq.start_q.channel == start_i.channel)))

  // Unit under proof
  logic visit_valid;
  trk_visit_t visit;
  trk_lane_read_t read;
  trk_state_access_t access;
  logic [NumChannels-1:0][RunTagW-1:0] tags;
  logic [NumChannels-1:0] start_late;
  logic [NumChannels-1:0] stopped;
  logic block_done_valid;
  trk_block_done_t block_done;
  logic overrun;
  logic overrun_seen;

  mrj_trk_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rate_i            (rate_i),
      .block_i           (block_i),
      .block_open_i      (block_open_i),
      .start_valid_i     (start_valid_i),
      .start_i           (start_i),
      .stop_valid_i      (stop_valid_i),
      .stop_channel_i    (stop_channel_i),
      .seek_done_valid_i (seek_done_valid_i),
      .seek_done_i       (seek_done_i),
      .flush_i           (flush_i),
      .visit_ready_i     (1'b1),
      .visit_valid_o     (visit_valid),
      .visit_o           (visit),
      .read_o            (read),
      .access_o          (access),
      .state_o           (state),
      .tag_o             (tags),
      .start_late_o      (start_late),
      .stopped_o         (stopped),
      .block_done_valid_o(block_done_valid),
      .block_done_o      (block_done),
      .overrun_o         (overrun),
      .overrun_seen_o    (overrun_seen)
  );

  mrj_trk_visit_checks #(
      .Spaced(Spaced)
  ) u_checks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_valid_i     (start_valid_i),
      .access_i          (access),
      .block_valid_i     (block_i.valid),
      .listed_i          (u_seq.running | u_seq.may_start_next),
      .flush_i           (flush_i),
      .flush_allowed_i   (u_seq.active_q && u_seq.prev_q.valid && 32'(u_seq.frame_q) == VisitLead),
      .block_done_valid_i(block_done_valid),
      .overrun_i         (overrun)
  );

  // Helper invariants for the induction: the fetched visits are the current
  // one after its command and the one before up to its write-back, and
  // visits go out in channel order with every candidate above the current one
  localparam int unsigned WriteOffset = VisitLead + WriteBackDelay;

  logic [NumChannels-1:0] candidates;
  logic [NumChannels-1:0] at_or_below;

  assign candidates = u_seq.list_q | u_seq.may_start;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      at_or_below[channel] = ChannelW'(channel) <= u_seq.cur_q.channel;
    end
  end

  `MRJ_PROVE(HelpIdle, !rst_ni || u_seq.active_q || (!u_seq.cur_q.valid && !u_seq.prev_q.valid))
  `MRJ_PROVE(HelpFrame, !rst_ni || 32'(u_seq.frame_q) < VisitClocks)
  `MRJ_PROVE(
      HelpOrder,
      !rst_ni || !(u_seq.active_q && u_seq.cur_q.valid && u_seq.prev_q.valid) || u_seq.prev_q.channel < u_seq.cur_q.channel)
  `MRJ_PROVE(HelpAhead,
             !rst_ni || !(u_seq.active_q && u_seq.cur_q.valid) || (candidates & at_or_below) == '0)

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_help
    logic current;
    logic previous;

    assign current = u_seq.active_q && u_seq.cur_q.valid &&
        u_seq.cur_q.channel == ChannelW'(channel) && u_seq.frame_q != '0;
    assign previous = u_seq.active_q && u_seq.prev_q.valid &&
        u_seq.prev_q.channel == ChannelW'(channel) && 32'(u_seq.frame_q) <= WriteOffset;

    `MRJ_PROVE(HelpOutstanding,
               !rst_ni || u_checks.outstanding_q[channel] == 2'(current) + 2'(previous))
  end

  logic unused_outputs;
  assign unused_outputs = ^{visit_valid, visit, read, tags, start_late, stopped, block_done,
                            overrun_seen};

endmodule
