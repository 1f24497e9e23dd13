// Visit sequencer of the tracking engine
//
// At each boundary we decide every channel's starts and stops and take the
// channels that run as the block's visit list. The visits then go out in
// channel order, one frame of 33 clocks each and back to back: a frame starts
// with the visit command and the fetch of its channel, reads that visit's lane
// words from offset 10 on, and writes back the visit of the frame before.
// A cut clock stalls the whole schedule for one cycle.

`include "mrj_assert.svh"

module mrj_trk_seq
  import mrj_trk_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  trk_rate_e                                        rate_i,
    input  trk_block_t                                       block_i,
    input  logic                                             start_valid_i,
    input  trk_start_t                                       start_i,
    input  logic                                             stop_valid_i,
    input  logic              [   ChannelW-1:0]              stop_channel_i,
    input  logic                                             seek_done_valid_i,
    input  trk_seek_done_t                                   seek_done_i,
    input  logic                                             flush_i,
    input  logic                                             visit_ready_i,
    output logic                                             visit_valid_o,
    output trk_visit_t                                       visit_o,
    output trk_lane_read_t                                   read_o,
    output trk_state_access_t                                access_o,
    output trk_chan_state_e   [NumChannels-1:0]              state_o,
    output logic              [NumChannels-1:0][RunTagW-1:0] tag_o,
    output logic              [NumChannels-1:0]              start_late_o,
    output logic              [NumChannels-1:0]              stopped_o,
    output logic                                             block_done_valid_o,
    output trk_block_done_t                                  block_done_o,
    output logic                                             overrun_o,
    output logic                                             overrun_seen_o
);

  localparam int unsigned FrameW = $clog2(VisitClocks);
  localparam int unsigned ReadStart = VisitLead - 2;
  localparam int unsigned VisitEnd = VisitLead;
  localparam int unsigned WriteOffset = VisitLead + WriteBackDelay;
  localparam logic [FrameW-1:0] LastOffset = FrameW'(VisitClocks - 1);
  localparam logic [BufferWordW-1:0] LastWord = BufferWordW'(VisitClocks - 1);

  typedef struct packed {
    logic                    valid;
    logic [ChannelW-1:0]     channel;
    logic [RunTagW-1:0]      tag;
    logic                    first;
    logic [BlockPosW-1:0]    first_sample;
    logic [BufferWordW-1:0]  first_word;
    logic                    tic;
    logic                    last;
    logic                    bank;
    logic [SampleCountW-1:0] block_first;
  } visit_rec_t;

  // Rate
  logic [BlockPosW-1:0] block_samples;

  always_comb begin
    case (rate_i)
      RATE_20M46: block_samples = BlockPosW'(660);
      RATE_4M092: block_samples = BlockPosW'(132);
      default:    block_samples = BlockPosW'(66);
    endcase
  end

  // Commands are taken one cycle late, so that a command in a boundary cycle
  // is applied after that boundary's decisions
  logic start_valid_q;
  trk_start_t start_q;
  logic stop_valid_q;
  logic [ChannelW-1:0] stop_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
      stop_valid_q  <= 1'b0;
    end else begin
      start_valid_q <= start_valid_i;
      stop_valid_q  <= stop_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    start_q        <= start_i;
    stop_channel_q <= stop_channel_i;
  end

  // Schedule state
  logic active_q, active_d;
  logic [FrameW-1:0] frame_q, frame_d;
  visit_rec_t cur_q, cur_d, prev_q, prev_d;
  logic [NumChannels-1:0] list_q, list_d;
  logic [SampleCountW-1:0] block_first_q;
  logic block_tic_q;
  logic block_bank_q;
  logic overrun_seen_q;
  logic stall;
  logic busy;
  logic overrun;
  logic skipped_block;
  trk_block_done_t [1:0] done_queue_q, done_queue_d;
  logic [1:0] done_count_q, done_count_d;
  logic done_pop;

  assign stall   = flush_i;
  assign busy    = list_q != '0 || cur_q.valid || (prev_q.valid && frame_q <= FrameW'(VisitEnd));
  assign overrun = block_i.valid && busy;

  // Channel table
  trk_chan_state_e [NumChannels-1:0] state_q, state_d;
  logic [NumChannels-1:0][RunTagW-1:0] tag_q, tag_d;
  logic [NumChannels-1:0] seek_q, seek_d;
  logic [NumChannels-1:0] first_q, first_d;
  logic [SampleCountW-1:0] start_sample_q[NumChannels];
  logic [NumChannels-1:0] late_q, late_d, stopped_q, stopped_d;
  logic [NumChannels-1:0] started_now;
  logic [NumChannels-1:0] running;

  // Next visit, the lowest listed channel
  logic [ChannelW-1:0] pick;
  logic pick_valid;
  logic [NumChannels-1:0] pick_mask;
  visit_rec_t next_rec;

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (list_q[channel]) begin
        pick       = ChannelW'(channel);
        pick_valid = 1'b1;
      end
    end
    pick_mask = '0;
    pick_mask[pick] = pick_valid;
  end

  assign next_rec = '{
          valid: pick_valid,
          channel: pick,
          tag: tag_q[pick],
          first: first_q[pick],
          first_sample: first_q[pick] ? start_sample_q[pick][BlockPosW-1:0] : '0,
          first_word: '0,
          tic: block_tic_q,
          last: (list_q & ~pick_mask) == '0,
          bank: block_bank_q,
          block_first: block_first_q
      };

  // Frames. A fetch always comes after the write-back of the same channel's
  // visit before, which is at offset 18 of the frame after its own command.
  // That command is at least two frames back, because a boundary that comes
  // while a block's last command frame runs is an overrun.
  logic frame_end;
  logic take_next;

  assign frame_end = active_q && !stall && frame_q == LastOffset;
  assign take_next = pick_valid && !overrun && (frame_end || !active_q);

  always_comb begin
    active_d = active_q;
    frame_d  = frame_q;
    cur_d    = cur_q;
    prev_d   = prev_q;
    list_d   = list_q;

    if (active_q && !stall) begin
      frame_d = frame_q + 1'b1;
    end

    if (frame_end) begin
      frame_d = '0;
      prev_d  = cur_q;
      cur_d   = '0;
      if (!cur_q.valid && !(pick_valid && !overrun)) begin
        active_d = 1'b0;
      end
    end

    if (take_next) begin
      active_d = 1'b1;
      frame_d  = '0;
      cur_d    = next_rec;
      list_d   = list_q & ~pick_mask;
    end

    // Start word, one cycle after the command. For P = 20 we take d div 20 as
    // d x 3277 / 2^16, which is exact for every d below 660.
    if (active_q && frame_q == '0 && cur_q.valid && cur_q.first) begin
      case (rate_i)
        RATE_20M46: cur_d.first_word = BufferWordW'((22'(cur_q.first_sample) * 22'd3277) >> 16);
        RATE_4M092: cur_d.first_word = BufferWordW'(cur_q.first_sample >> 2);
        default:    cur_d.first_word = BufferWordW'(cur_q.first_sample >> 1);
      endcase
    end

    // Overrun: the visits already commanded run to their end, the rest are
    // skipped, and the last commanded one closes the block
    skipped_block = 1'b0;
    if (overrun && list_q != '0) begin
      list_d = '0;
      if (cur_d.valid) begin
        cur_d.last = 1'b1;
      end else if (frame_end && prev_d.valid) begin
        prev_d.last = 1'b1;
      end else begin
        skipped_block = 1'b1;
      end
    end

    if (block_i.valid) begin
      list_d = running;
    end
  end

  // Boundary decisions, then the commands of the cycle

  always_comb begin
    state_d     = state_q;
    tag_d       = tag_q;
    seek_d      = seek_q;
    first_d     = first_q;
    late_d      = '0;
    stopped_d   = '0;
    started_now = '0;

    for (int channel = 0; channel < NumChannels; channel++) begin
      logic [SampleCountW-1:0] distance;

      distance = start_sample_q[channel] - block_i.first_sample;

      if (seek_done_valid_i && seek_done_i.channel == ChannelW'(channel)
          && seek_done_i.tag == tag_q[channel] && state_q[channel] == CH_ARMED) begin
        seek_d[channel] = 1'b1;
      end

      if (block_i.valid) begin
        if (overrun) begin
          if (state_q[channel] != CH_STOPPED) begin
            state_d[channel]   = CH_STOPPED;
            stopped_d[channel] = 1'b1;
          end
        end else begin
          case (state_q[channel])
            CH_ARMED: begin
              if (distance < SampleCountW'(block_samples) && seek_q[channel]) begin
                state_d[channel]     = CH_RUNNING;
                first_d[channel]     = 1'b1;
                started_now[channel] = 1'b1;
              end else if (distance < SampleCountW'(block_samples) || distance[SampleCountW-1]) begin
                state_d[channel] = CH_STOPPED;
                late_d[channel]  = 1'b1;
              end
            end
            CH_STOPPING: begin
              state_d[channel]   = CH_STOPPED;
              stopped_d[channel] = 1'b1;
            end
            default: ;
          endcase
        end
      end
    end

    for (int channel = 0; channel < NumChannels; channel++) begin
      running[channel] = state_d[channel] == CH_RUNNING || state_d[channel] == CH_STOPPING;
    end

    if (take_next) begin
      first_d[pick] = 1'b0;
    end

    if (stop_valid_q) begin
      case (state_d[stop_channel_q])
        CH_ARMED: begin
          state_d[stop_channel_q]   = CH_STOPPED;
          stopped_d[stop_channel_q] = 1'b1;
        end
        CH_RUNNING: state_d[stop_channel_q] = CH_STOPPING;
        default: ;
      endcase
    end

    if (start_valid_q) begin
      state_d[start_q.channel] = CH_ARMED;
      tag_d[start_q.channel]   = tag_q[start_q.channel] + 1'b1;
      seek_d[start_q.channel]  = 1'b0;
      first_d[start_q.channel] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NumChannels{CH_STOPPED}};
      tag_q          <= '0;
      seek_q         <= '0;
      first_q        <= '0;
      late_q         <= '0;
      stopped_q      <= '0;
      active_q       <= 1'b0;
      frame_q        <= '0;
      cur_q          <= '0;
      prev_q         <= '0;
      list_q         <= '0;
      block_first_q  <= '0;
      block_tic_q    <= 1'b0;
      block_bank_q   <= 1'b0;
      done_queue_q   <= '0;
      done_count_q   <= '0;
      overrun_o      <= 1'b0;
      overrun_seen_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      tag_q        <= tag_d;
      seek_q       <= seek_d;
      first_q      <= first_d;
      late_q       <= late_d;
      stopped_q    <= stopped_d;
      active_q     <= active_d;
      frame_q      <= frame_d;
      cur_q        <= cur_d;
      prev_q       <= prev_d;
      list_q       <= list_d;
      done_queue_q <= done_queue_d;
      done_count_q <= done_count_d;
      overrun_o    <= overrun;
      if (overrun) begin
        overrun_seen_q <= 1'b1;
      end
      if (block_i.valid) begin
        block_first_q <= block_i.first_sample;
        block_tic_q   <= block_i.tic;
        block_bank_q  <= block_i.bank;
      end
    end
  end

  // Start samples, and the start position once the channel runs
  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (start_valid_q && start_q.channel == ChannelW'(channel)) begin
        start_sample_q[channel] <= start_q.start_sample;
      end else if (started_now[channel]) begin
        start_sample_q[channel][BlockPosW-1:0] <=
            BlockPosW'(start_sample_q[channel] - block_i.first_sample);
      end
    end
  end

  // Blocks that end with no visit in flight: a block with no channel listed,
  // and the block of an overrun that skipped all its visits. They are reported
  // once the visits of earlier blocks have ended.
  assign done_pop = done_count_q != '0 && !active_q;

  always_comb begin
    done_queue_d = done_queue_q;
    done_count_d = done_count_q;
    if (done_pop) begin
      done_queue_d[0] = done_queue_q[1];
      done_count_d    = done_count_q - 1'b1;
    end
    if (skipped_block) begin
      done_queue_d[done_count_d[0]] = '{first_sample: block_first_q, tic: block_tic_q};
      done_count_d = done_count_d + 1'b1;
    end
    if (block_i.valid && running == '0) begin
      done_queue_d[done_count_d[0]] = '{first_sample: block_i.first_sample, tic: block_i.tic};
      done_count_d = done_count_d + 1'b1;
    end
  end

  // Visit command and state access
  assign visit_valid_o = active_q && frame_q == '0 && cur_q.valid;
  assign visit_o = '{
          channel: cur_q.channel,
          tag: cur_q.tag,
          first: cur_q.first,
          first_sample: cur_q.first_sample,
          tic: cur_q.tic,
          last: cur_q.last
      };

  assign access_o = '{
          fetch: visit_valid_o,
          fetch_channel: cur_q.channel,
          write: active_q && !stall && frame_q == FrameW'(WriteOffset) && prev_q.valid,
          write_channel: prev_q.channel
      };

  // Lane-word reads: the tail of the previous frame's visit, then the head of this one
  logic tail;
  logic read_visit;
  logic read_bank;
  logic [BufferWordW-1:0] read_first;
  logic [BufferWordW-1:0] read_word;

  assign tail = frame_q < FrameW'(ReadStart);
  assign read_visit = tail ? prev_q.valid : cur_q.valid;
  assign read_bank = tail ? prev_q.bank : cur_q.bank;
  assign read_first = tail ? prev_q.first_word : cur_q.first_word;
  assign read_word  = tail ? BufferWordW'(frame_q + FrameW'(VisitClocks - ReadStart))
                           : BufferWordW'(frame_q - FrameW'(ReadStart));

  assign read_o = '{
          valid: active_q && read_visit && read_word >= read_first,
          bank: read_bank,
          word: read_word,
          first: read_word == read_first,
          last: read_word == LastWord
      };

  // Block done
  assign block_done_valid_o = (active_q && !stall && frame_q == FrameW'(VisitEnd)
                               && prev_q.valid && prev_q.last) || done_pop;
  assign block_done_o = done_pop ? done_queue_q[0] : '{
          first_sample: prev_q.block_first,
          tic: prev_q.tic
      };

  assign start_late_o = late_q;
  assign stopped_o = stopped_q;
  assign state_o = state_q;
  assign tag_o = tag_q;
  assign overrun_seen_o = overrun_seen_q;

  // Assertions
  `MRJ_STATIC_ASSERT(WriteInFrame, WriteOffset < VisitClocks && WriteOffset > VisitEnd)
  `MRJ_STATIC_ASSERT(ReadAfterCommand, ReadStart > 0)
  `MRJ_ASSERT_KNOWN(BlockValidKnown, block_i.valid)
  `MRJ_ASSERT_KNOWN(FlushKnown, flush_i)
  `MRJ_ASSERT(VisitTaken, visit_valid_o |-> visit_ready_i)
  `MRJ_ASSERT(FlushAfterVisit, flush_i |-> active_q && prev_q.valid && frame_q == FrameW'(VisitEnd))
  `MRJ_ASSERT(FlushOneCycle, flush_i |=> !flush_i)
  `MRJ_ASSERT(StartOfStopped, start_valid_q |-> state_q[start_q.channel] == CH_STOPPED)
  `MRJ_ASSERT(
      DoneQueueBound,
      done_count_q <= 2'd2 && (done_count_q != 2'd2 || done_pop || !(skipped_block || block_i.valid)))
`ifndef MRJ_TRK_FAST_STROBES
  `MRJ_ASSERT(NoSampleOverrun, !overrun)
`endif

`ifdef MRJ_ASSERTIONS_ON
  // Visits fetched and not yet written back, per channel
  logic [NumChannels-1:0][1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        outstanding_q[channel] <= outstanding_q[channel]
            + 2'(access_o.fetch && access_o.fetch_channel == ChannelW'(channel))
            - 2'(access_o.write && access_o.write_channel == ChannelW'(channel));
      end
    end
  end

  `MRJ_ASSERT(FetchAfterWriteBack, access_o.fetch |-> outstanding_q[access_o.fetch_channel] == '0)
  `MRJ_ASSERT(WriteBackOfFetched, access_o.write |-> outstanding_q[access_o.write_channel] != '0)
  `MRJ_ASSERT(FetchNotWithWrite, !(access_o.fetch && access_o.write))
`endif

  `MRJ_COVER(NextBlockInTail, take_next && frame_end && prev_q.valid && prev_q.last)
  `MRJ_COVER(OverrunSeen, overrun)
  `MRJ_COVER(StartWithStop, block_i.valid && stop_valid_q && started_now[stop_channel_q])

endmodule
