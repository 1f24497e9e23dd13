// Visit sequencer of the tracking engine
//
// At each boundary we decide the starts and stops and send the running
// channels' visits in channel order, one 33-clock frame each and back to back.
// A frame carries the visit command with its fetch, the lane-word reads from
// offset 10 on and the write-back of the visit before, and a cut clock stalls
// it for one cycle. The start samples sit in a RAM, and between boundaries we
// read each armed channel's start sample once and keep only where it lies
// against the next boundary, so the boundary still decides in its own cycle.
// After a RATE write the input unit restarts the block, and we place the armed
// channels again once it reports the new block's first sample.

`include "mrj_assert.svh"

module mrj_trk_seq
  import mrj_trk_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  trk_rate_e                                        rate_i,
    input  trk_block_t                                       block_i,
    input  trk_block_open_t                                  block_open_i,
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

  // The wrapper keeps a 64 x 32 array in flip-flops, so the product build pads
  // the start samples to the 64 x 64 macro
  localparam int unsigned StartWordW = (NumChannels >= 64) ? 64 : SampleCountW;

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

  // Where an armed channel's start sample lies against the next boundary
  typedef enum logic [1:0] {
    START_UNKNOWN = 2'd0,
    START_LATER   = 2'd1,
    START_IN_NEXT = 2'd2,
    START_PASSED  = 2'd3
  } start_place_e;

  typedef struct packed {
    logic                valid;
    logic [ChannelW-1:0] channel;
  } lookup_t;

  typedef struct packed {
    logic                    valid;
    logic [ChannelW-1:0]     channel;
    logic [SampleCountW-1:0] start_sample;
  } probe_t;

  typedef struct packed {
    logic                 valid;
    logic [ChannelW-1:0]  channel;
    logic [BlockPosW-1:0] position;
  } opening_t;

  // Rate
  logic [BlockPosW-1:0] block_samples;

  always_comb begin
    case (rate_i)
      RATE_20M46: block_samples = BlockPosW'(660);
      RATE_4M092: block_samples = BlockPosW'(132);
      default:    block_samples = BlockPosW'(66);
    endcase
  end

  function automatic start_place_e place_of(logic [SampleCountW-1:0] distance,
                                            logic [BlockPosW-1:0] samples);
    if (distance < SampleCountW'(samples)) begin
      return START_IN_NEXT;
    end else if (distance[SampleCountW-1]) begin
      return START_PASSED;
    end
    return START_LATER;
  endfunction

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
  logic block_open_q, block_open_d;
  logic block_visited_q, block_visited_d;
  logic closed_empty;
  logic done_push;

  // Channel table. A pending channel was armed at the last boundary without a
  // known place and waits for its decision, with its seek flag of that
  // boundary in ready. Only a ready one can start, so only those hold back
  // the visits above them.
  trk_chan_state_e [NumChannels-1:0] state_q, state_d;
  logic [NumChannels-1:0][RunTagW-1:0] tag_q, tag_d;
  logic [NumChannels-1:0] seek_q, seek_d;
  logic [NumChannels-1:0] first_q, first_d;
  start_place_e [NumChannels-1:0] place_q, place_d;
  logic [NumChannels-1:0] pending_q, pending_d;
  logic [NumChannels-1:0] ready_q, ready_d;
  logic [NumChannels-1:0] may_start;
  logic [NumChannels-1:0] may_start_next;
  logic [NumChannels-1:0] late_q, late_d, stopped_q, stopped_d;
  logic [NumChannels-1:0] armed;
  logic [NumChannels-1:0] unplaced;
  logic [NumChannels-1:0] in_next;
  logic [NumChannels-1:0] running;

  assign stall = flush_i;
  assign may_start = pending_q & ready_q;
  assign may_start_next = pending_d & ready_d;
  assign busy    = list_q != '0 || pending_q != '0 || cur_q.valid
                   || (prev_q.valid && frame_q <= FrameW'(VisitEnd));
  assign overrun = block_i.valid && busy;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      armed[channel]    = state_q[channel] == CH_ARMED;
      unplaced[channel] = armed[channel] && place_q[channel] == START_UNKNOWN;
      in_next[channel]  = armed[channel] && place_q[channel] == START_IN_NEXT;
    end
  end

  // Expected first sample of the next boundary. A RATE write restarts the
  // block, so when the input reports a block in progress that starts
  // elsewhere, or the rate has moved, we take its first sample and place every
  // armed channel again. The places are used only when the boundary brings
  // the expected sample. The rate the unit leaves reset with counts as
  // unmoved, whatever reset value ctrl has.
  logic [SampleCountW-1:0] expected_first_q;
  trk_rate_e rate_q;
  logic rate_known_q;
  logic rate_moving;
  logic rate_moved_q;
  logic restarted;
  logic as_expected;
  logic [SampleCountW-1:0] start_from;

  assign rate_moving = rate_known_q && rate_i != rate_q;
  assign restarted = block_open_i.valid && !block_i.valid && !rate_moving
                     && (rate_moved_q || block_open_i.first_sample != expected_first_q);
  assign as_expected = block_i.first_sample == expected_first_q && !rate_moved_q && !rate_moving;

  always_comb begin
    if (block_i.valid) begin
      start_from = block_i.first_sample + SampleCountW'(block_samples);
    end else if (restarted) begin
      start_from = block_open_i.first_sample;
    end else begin
      start_from = expected_first_q;
    end
  end

  // Start-sample reads. The probe register takes each read, mostly for one
  // cycle, and a read that finds it busy is dropped and issued again. The
  // decisions that may start a channel and the start position of the next
  // first visit come first, then the other decisions and the places of armed
  // channels. Otherwise the probe keeps the lowest channel that may start at
  // the next boundary, which is then decided in the boundary cycle. The
  // opening register holds the start position of the next first visit until
  // its command.
  lookup_t lookup_q, lookup_d;
  probe_t probe_q, probe_d;
  opening_t opening_q, opening_d;
  logic [NumChannels-1:0] in_flight;
  logic [NumChannels-1:0] urgent;
  logic [NumChannels-1:0] to_open;
  logic [NumChannels-1:0] spare;
  logic [NumChannels-1:0] to_read;
  logic [ChannelW-1:0] read_channel;
  logic [ChannelW-1:0] spare_channel;
  logic prefetched;
  logic probe_keep;
  logic ram_write;
  logic ram_read;
  logic [StartWordW-1:0] ram_rdata;

  always_comb begin
    in_flight = '0;
    if (lookup_q.valid) begin
      in_flight[lookup_q.channel] = 1'b1;
    end
    if (probe_q.valid) begin
      in_flight[probe_q.channel] = 1'b1;
    end

    for (int channel = 0; channel < NumChannels; channel++) begin
      to_open[channel] = list_q[channel] && first_q[channel]
                         && (!opening_q.valid || ChannelW'(channel) < opening_q.channel);
    end
    urgent = may_start | to_open;
    spare  = (rate_moved_q ? armed : in_next) & seek_q;
    if (block_i.valid) begin
      to_read = (as_expected ? unplaced : armed) & seek_q & ~in_flight;
    end else if (urgent != '0) begin
      to_read = urgent & ~in_flight;
    end else if (pending_q != '0) begin
      to_read = pending_q & ~in_flight;
    end else if (unplaced != '0) begin
      to_read = unplaced & ~in_flight;
    end else begin
      to_read = spare & ~in_flight;
    end

    read_channel  = '0;
    spare_channel = '0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (to_read[channel]) begin
        read_channel = ChannelW'(channel);
      end
      if (spare[channel]) begin
        spare_channel = ChannelW'(channel);
      end
    end
  end

  assign prefetched = probe_q.valid && !block_i.valid && (pending_q | urgent | unplaced) == '0
                      && spare != '0 && probe_q.channel == spare_channel;
  assign ram_write = start_valid_q;
  assign ram_read = to_read != '0 && !ram_write && !overrun && !prefetched;

  mrj_ram_sp #(
      .Words(NumChannels),
      .Width(StartWordW)
  ) u_start_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? start_q.channel : read_channel),
      .wdata_i(StartWordW'(start_q.start_sample)),
      .rdata_o(ram_rdata)
  );

  if (StartWordW > SampleCountW) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^ram_rdata[StartWordW-1:SampleCountW];
  end

  // Probed channel against this block, and in the boundary cycle against the
  // block just completed
  logic [SampleCountW-1:0] distance;
  logic [SampleCountW-1:0] next_distance;
  logic [SampleCountW-1:0] boundary_distance;
  start_place_e boundary_place;
  logic decide;
  logic in_block;
  logic start_now;
  logic late_now;

  assign distance          = probe_q.start_sample - block_first_q;
  assign next_distance     = probe_q.start_sample - expected_first_q;
  assign boundary_distance = probe_q.start_sample - block_i.first_sample;
  assign boundary_place    = place_of(boundary_distance, block_samples);

  assign decide            = probe_q.valid && pending_q[probe_q.channel] && !block_i.valid;
  assign in_block          = distance < SampleCountW'(block_samples);
  assign start_now         = decide && in_block && ready_q[probe_q.channel];
  assign late_now          = decide && !start_now && (in_block || distance[SampleCountW-1]);

  // Next visit, the lowest listed channel once no pending channel lies below
  // it and the start position of a first visit is at hand
  logic [NumChannels-1:0] candidates;
  logic [ChannelW-1:0] pick;
  logic pick_valid;
  logic pick_probed;
  logic pick_opened;
  logic pick_ready;
  logic pick_first;
  logic [BlockPosW-1:0] first_position;
  logic [NumChannels-1:0] pick_mask;
  visit_rec_t next_rec;

  assign candidates = list_q | may_start;

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (candidates[channel]) begin
        pick       = ChannelW'(channel);
        pick_valid = 1'b1;
      end
    end
    pick_mask = '0;
    pick_mask[pick] = pick_valid;
  end

  assign pick_probed = probe_q.valid && probe_q.channel == pick;
  assign pick_opened = opening_q.valid && opening_q.channel == pick;
  assign pick_first = first_q[pick] || pending_q[pick];
  assign first_position = pick_opened ? opening_q.position : distance[BlockPosW-1:0];
  assign pick_ready  = pick_valid && (pending_q[pick] ? pick_probed && start_now
                                                      : !first_q[pick] || pick_opened);

  assign next_rec = '{
          valid: pick_ready,
          channel: pick,
          tag: tag_q[pick],
          first: pick_first,
          first_sample: pick_first ? first_position : '0,
          first_word: '0,
          tic: block_tic_q,
          last: (candidates & ~pick_mask) == '0,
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
  assign take_next = pick_ready && !overrun && (frame_end || !active_q);

  always_comb begin
    active_d        = active_q;
    frame_d         = frame_q;
    cur_d           = cur_q;
    prev_d          = prev_q;
    list_d          = list_q;
    block_open_d    = block_open_q;
    block_visited_d = block_visited_q;
    closed_empty    = 1'b0;

    if (start_now) begin
      list_d[probe_q.channel] = 1'b1;
    end

    if (active_q && !stall) begin
      frame_d = frame_q + 1'b1;
    end

    if (frame_end) begin
      frame_d = '0;
      prev_d  = cur_q;
      cur_d   = '0;
      if (!cur_q.valid && !take_next) begin
        active_d = 1'b0;
      end
    end

    if (take_next) begin
      active_d        = 1'b1;
      frame_d         = '0;
      cur_d           = next_rec;
      list_d          = list_d & ~pick_mask;
      block_visited_d = 1'b1;
      if (next_rec.last) begin
        block_open_d = 1'b0;
      end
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

    // A block whose last visit went out while a channel above it waited for
    // its decision is closed by the last decision
    if (block_open_d && !block_i.valid && (list_d | may_start_next) == '0) begin
      block_open_d = 1'b0;
      if (cur_d.valid) begin
        cur_d.last = 1'b1;
      end else if (block_visited_q && prev_d.valid && frame_d <= FrameW'(VisitEnd)) begin
        prev_d.last = 1'b1;
      end else begin
        closed_empty = 1'b1;
      end
    end

    // Overrun: the visits already commanded run to their end, the rest are
    // skipped, and the last commanded one closes the block
    skipped_block = 1'b0;
    if (overrun && block_open_q) begin
      list_d       = '0;
      block_open_d = 1'b0;
      if (cur_d.valid) begin
        cur_d.last = 1'b1;
      end else if (frame_end && prev_d.valid) begin
        prev_d.last = 1'b1;
      end else begin
        skipped_block = 1'b1;
      end
    end

    if (block_i.valid) begin
      list_d          = running;
      block_open_d    = (running | may_start_next) != '0;
      block_visited_d = 1'b0;
    end
  end

  // Probe and opening. A first visit found by a read or a decision goes to
  // the opening register when that is free or holds a later channel, and is
  // read again otherwise. A lower channel must win, because a deferred start
  // below the opening would otherwise wait for it forever.
  always_comb begin
    logic opening_free;
    logic probe_opens;

    probe_keep = prefetched && !overrun && !(start_valid_q && start_q.channel == probe_q.channel);
    probe_d = probe_q;
    probe_d.valid = probe_keep;
    lookup_d = '{valid: ram_read, channel: read_channel};
    if (lookup_q.valid && !probe_keep && !overrun
        && !(start_valid_q && start_q.channel == lookup_q.channel)) begin
      probe_d = '{
          valid: 1'b1,
          channel: lookup_q.channel,
          start_sample: ram_rdata[SampleCountW-1:0]
      };
    end

    opening_d = opening_q;
    opening_free = !opening_q.valid || (take_next && pick_opened)
                   || probe_q.channel < opening_q.channel;
    if (take_next && pick_opened) begin
      opening_d.valid = 1'b0;
    end
    probe_opens = 1'b0;
    if (probe_q.valid && !overrun) begin
      if (block_i.valid) begin
        probe_opens = armed[probe_q.channel] && boundary_place == START_IN_NEXT
                      && seek_q[probe_q.channel];
      end else if (decide) begin
        probe_opens = start_now && !(take_next && pick_probed);
      end else begin
        probe_opens = list_q[probe_q.channel] && first_q[probe_q.channel];
      end
    end
    if (probe_opens && opening_free) begin
      opening_d = '{
          valid: 1'b1,
          channel: probe_q.channel,
          position: block_i.valid ? boundary_distance[BlockPosW-1:0] : distance[BlockPosW-1:0]
      };
    end
    if (overrun) begin
      opening_d.valid = 1'b0;
    end
  end

  // Boundary decisions, then the commands of the cycle

  always_comb begin
    state_d   = state_q;
    tag_d     = tag_q;
    seek_d    = seek_q;
    first_d   = first_q;
    place_d   = place_q;
    pending_d = pending_q;
    ready_d   = ready_q;
    late_d    = '0;
    stopped_d = '0;

    for (int channel = 0; channel < NumChannels; channel++) begin
      start_place_e place;

      place = as_expected ? place_q[channel] : START_UNKNOWN;
      if (probe_q.valid && probe_q.channel == ChannelW'(channel)) begin
        place = boundary_place;
      end

      if (seek_done_valid_i && seek_done_i.channel == ChannelW'(channel)
          && seek_done_i.tag == tag_q[channel] && state_q[channel] == CH_ARMED) begin
        seek_d[channel] = 1'b1;
      end

      if (block_i.valid) begin
        place_d[channel] = START_UNKNOWN;
        if (overrun) begin
          pending_d[channel] = 1'b0;
          if (state_q[channel] != CH_STOPPED) begin
            state_d[channel]   = CH_STOPPED;
            stopped_d[channel] = 1'b1;
          end
        end else begin
          case (state_q[channel])
            CH_ARMED: begin
              if (place == START_UNKNOWN) begin
                pending_d[channel] = 1'b1;
                ready_d[channel]   = seek_q[channel];
              end else if (place == START_IN_NEXT && seek_q[channel]) begin
                state_d[channel] = CH_RUNNING;
                first_d[channel] = 1'b1;
              end else if (place != START_LATER) begin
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

    // Place of an armed channel for the next boundary
    if (probe_q.valid && !block_i.valid && armed[probe_q.channel]
        && place_q[probe_q.channel] == START_UNKNOWN) begin
      place_d[probe_q.channel] = place_of(next_distance, block_samples);
    end

    // Restarted block
    if (restarted) begin
      place_d = {NumChannels{START_UNKNOWN}};
    end

    // Decision of a pending channel. One that was stopped meanwhile waits as
    // STOPPING and then takes the outcome of a stop after its boundary.
    if (decide) begin
      pending_d[probe_q.channel] = 1'b0;
      if (start_now) begin
        first_d[probe_q.channel] = 1'b1;
        if (state_q[probe_q.channel] == CH_ARMED) begin
          state_d[probe_q.channel] = CH_RUNNING;
        end
      end else if (late_now) begin
        state_d[probe_q.channel] = CH_STOPPED;
        late_d[probe_q.channel]  = 1'b1;
      end else if (state_q[probe_q.channel] == CH_STOPPING) begin
        state_d[probe_q.channel]   = CH_STOPPED;
        stopped_d[probe_q.channel] = 1'b1;
      end
    end

    if (take_next) begin
      first_d[pick] = 1'b0;
    end

    if (stop_valid_q) begin
      case (state_d[stop_channel_q])
        CH_ARMED: begin
          if (pending_d[stop_channel_q]) begin
            state_d[stop_channel_q] = CH_STOPPING;
          end else begin
            state_d[stop_channel_q]   = CH_STOPPED;
            stopped_d[stop_channel_q] = 1'b1;
          end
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
      place_d[start_q.channel] = place_of(start_q.start_sample - start_from, block_samples);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= {NumChannels{CH_STOPPED}};
      tag_q            <= '0;
      seek_q           <= '0;
      first_q          <= '0;
      place_q          <= {NumChannels{START_UNKNOWN}};
      pending_q        <= '0;
      ready_q          <= '0;
      late_q           <= '0;
      stopped_q        <= '0;
      expected_first_q <= '0;
      rate_q           <= RATE_20M46;
      rate_known_q     <= 1'b0;
      rate_moved_q     <= 1'b0;
      lookup_q         <= '0;
      probe_q          <= '0;
      opening_q        <= '0;
      active_q         <= 1'b0;
      frame_q          <= '0;
      cur_q            <= '0;
      prev_q           <= '0;
      list_q           <= '0;
      block_open_q     <= 1'b0;
      block_visited_q  <= 1'b0;
      block_first_q    <= '0;
      block_tic_q      <= 1'b0;
      block_bank_q     <= 1'b0;
      done_queue_q     <= '0;
      done_count_q     <= '0;
      overrun_o        <= 1'b0;
      overrun_seen_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      tag_q        <= tag_d;
      seek_q       <= seek_d;
      first_q      <= first_d;
      place_q      <= place_d;
      pending_q    <= pending_d;
      ready_q      <= ready_d;
      late_q       <= late_d;
      stopped_q    <= stopped_d;
      rate_q       <= rate_i;
      rate_known_q <= 1'b1;
      if (block_i.valid) begin
        expected_first_q <= block_i.first_sample + SampleCountW'(block_samples);
        rate_moved_q     <= 1'b0;
      end else if (rate_moving) begin
        rate_moved_q <= 1'b1;
      end else if (restarted) begin
        expected_first_q <= block_open_i.first_sample;
        rate_moved_q     <= 1'b0;
      end
      lookup_q        <= lookup_d;
      probe_q         <= probe_d;
      opening_q       <= opening_d;
      active_q        <= active_d;
      frame_q         <= frame_d;
      cur_q           <= cur_d;
      prev_q          <= prev_d;
      list_q          <= list_d;
      block_open_q    <= block_open_d;
      block_visited_q <= block_visited_d;
      done_queue_q    <= done_queue_d;
      done_count_q    <= done_count_d;
      overrun_o       <= overrun;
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

  // Blocks that end with no visit in flight: a block with no channel listed, a
  // block whose decisions ended after its last visit, and the block of an
  // overrun that skipped all its visits. They are reported once the visits of
  // earlier blocks have ended.
  assign done_pop  = done_count_q != '0 && !active_q;
  assign done_push = skipped_block || closed_empty || block_i.valid;

  always_comb begin
    done_queue_d = done_queue_q;
    done_count_d = done_count_q;
    if (done_pop) begin
      done_queue_d[0] = done_queue_q[1];
      done_count_d    = done_count_q - 1'b1;
    end
    if (skipped_block || closed_empty) begin
      done_queue_d[done_count_d[0]] = '{first_sample: block_first_q, tic: block_tic_q};
      done_count_d = done_count_d + 1'b1;
    end
    if (block_i.valid && running == '0 && may_start_next == '0) begin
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
  `MRJ_ASSERT(DoneQueueBound,
              done_count_q <= 2'd2 && (done_count_q != 2'd2 || done_pop || !done_push))
  `MRJ_ASSERT(NoDecisionAtBoundary, block_i.valid && !busy |-> pending_q == '0)
  `MRJ_ASSERT(DecisionOfArmed, decide |-> state_q[probe_q.channel] inside {CH_ARMED, CH_STOPPING})
  `MRJ_ASSERT(ProbeKnown, probe_q.valid |-> !$isunknown(probe_q.start_sample))
  `MRJ_ASSERT(FirstVisitOpened,
              take_next && next_rec.first |-> pick_opened || pick_probed && start_now)
  `MRJ_ASSERT(OpeningListed,
              opening_q.valid |-> list_q[opening_q.channel] && first_q[opening_q.channel])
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
  `MRJ_COVER(StartWithStop,
             block_i.valid && stop_valid_q && running[stop_channel_q] && armed[stop_channel_q])
  `MRJ_COVER(RestartWithArmed, restarted && armed != '0)
  `MRJ_COVER(UnexpectedBoundary, block_i.valid && !overrun && !as_expected && armed != '0)
  `MRJ_COVER(BoundaryFromProbe,
             block_i.valid && !overrun && probe_q.valid && armed[probe_q.channel])
  `MRJ_COVER(ClosedByDecision, block_open_q && !block_open_d && !take_next && !overrun)
  `MRJ_COVER(PickWaits, pick_valid && !pick_ready && (frame_end || !active_q))

endmodule
