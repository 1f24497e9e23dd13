// Sequencer testbench: the input unit and the sequencer against a reference of the visit rules

module tb_trk_seq;
  import mrj_trk_pkg::*;

  localparam int unsigned RingBlocks = 8;
  localparam int unsigned MaxSamples = 660;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  logic sample_valid = 1'b0;
  logic [SampleW-1:0] sample = '0;
  trk_rate_e rate = RATE_20M46;
  logic [TicPeriodW-1:0] tic_period = '0;
  logic rate_write = 1'b0;
  logic tic_write = 1'b0;
  logic start_valid = 1'b0;
  trk_start_t start = '0;
  logic stop_valid = 1'b0;
  logic [ChannelW-1:0] stop_channel = '0;
  logic seek_valid = 1'b0;
  trk_seek_done_t seek = '0;
  logic flush = 1'b0;

  // Outputs
  logic [SampleCountW-1:0] sample_count;
  logic [SampleCountW-1:0] block_count;
  trk_block_t block;
  trk_block_open_t block_open;
  trk_lane_read_t read;
  logic word_valid;
  trk_lane_word_t word;
  logic visit_valid;
  trk_visit_t visit;
  trk_state_access_t access;
  trk_chan_state_e [NumChannels-1:0] state;
  logic [NumChannels-1:0][RunTagW-1:0] tag;
  logic [NumChannels-1:0] start_late;
  logic [NumChannels-1:0] stopped;
  logic block_done_valid;
  trk_block_done_t block_done;
  logic overrun;
  logic overrun_seen;

  mrj_trk_input u_input (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .rate_i        (rate),
      .tic_period_i  (tic_period),
      .rate_write_i  (rate_write),
      .tic_write_i   (tic_write),
      .read_i        (read),
      .flush_i       (flush),
      .sample_count_o(sample_count),
      .block_count_o (block_count),
      .block_o       (block),
      .block_open_o  (block_open),
      .word_valid_o  (word_valid),
      .word_o        (word)
  );

  mrj_trk_seq dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .rate_i            (rate),
      .block_i           (block),
      .block_open_i      (block_open),
      .start_valid_i     (start_valid),
      .start_i           (start),
      .stop_valid_i      (stop_valid),
      .stop_channel_i    (stop_channel),
      .seek_done_valid_i (seek_valid),
      .seek_done_i       (seek),
      .flush_i           (flush),
      .visit_ready_i     (1'b1),
      .visit_valid_o     (visit_valid),
      .visit_o           (visit),
      .read_o            (read),
      .access_o          (access),
      .state_o           (state),
      .tag_o             (tag),
      .start_late_o      (start_late),
      .stopped_o         (stopped),
      .block_done_valid_o(block_done_valid),
      .block_done_o      (block_done),
      .overrun_o         (overrun),
      .overrun_seen_o    (overrun_seen)
  );

  // Settings
  string mode;
  int unsigned channels;
  int unsigned blocks;
  int unsigned cut_percent;
  int unsigned seed;
  int unsigned rate_change;
  int unsigned rate_starts;
  int unsigned rate_arg;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic check(input bit good, input string what);
    if (!good) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $display("TEST FAILED: too many mismatches");
        $fatal(1);
      end
    end
  endtask

  function automatic int unsigned lanes_of(trk_rate_e value);
    return rate_lanes(value);
  endfunction

  function automatic int unsigned period_of(trk_rate_e value);
    case (value)
      RATE_20M46: return 4;
      RATE_4M092: return 20;
      default:    return 40;
    endcase
  endfunction

  // Reference: samples, blocks and channels
  typedef struct {
    int unsigned channel;
    int unsigned tag;
    bit first;
    int unsigned first_sample;
    bit tic;
    bit last;
    int unsigned block;
    bit optional;
  } visit_exp_t;

  typedef struct {
    int unsigned channel;
    int unsigned block;
    int unsigned first_word;
    int unsigned next_word;
    int unsigned command_cycle;
    int unsigned flushes;
    bit started;
  } visit_run_t;

  typedef struct {
    int unsigned first_sample;
    bit tic;
    int unsigned boundary_cycle;
    int unsigned listed;
    int unsigned last_clock;
    bit overrun;
    bit overwritten;
  } block_info_t;

  logic [SampleW-1:0] ring[RingBlocks][MaxSamples];
  block_info_t blocks_seen[$];
  visit_exp_t expected[$];
  visit_run_t running[$];
  int unsigned done_expected[$];

  int unsigned ref_count = 0;
  int unsigned ref_position = 0;
  int unsigned ref_first = 0;
  int unsigned ref_tic_count = 0;
  bit ref_tic_block = 1'b0;
  int unsigned ref_blocks = 0;

  trk_chan_state_e ref_state[NumChannels];
  int unsigned ref_tag[NumChannels];
  int unsigned ref_start[NumChannels];
  bit ref_seek[NumChannels];
  int unsigned outstanding[NumChannels];
  int unsigned last_fetch_cycle[NumChannels];
  int unsigned last_write_cycle[NumChannels];
  bit late_now[NumChannels];
  bit stopped_now[NumChannels];

  // Reference outputs of the last two cycles, the sequencer shows them two cycles later
  trk_chan_state_e state_delay[2][NumChannels];
  int unsigned tag_delay[2][NumChannels];
  bit late_delay[2][NumChannels];
  bit stopped_delay[2][NumChannels];

  // At the first boundary after a RATE write the sequencer cannot know the
  // block's first sample in advance. It decides the channels armed then one at
  // a time after the boundary, so until the block's visits have ended and
  // DecideCycles have passed their state may still read ARMED (STOPPING after
  // a stop), their START_LATE and STOPPED pulses may come later than the
  // reference's, and the last visit may go out with last = 0.
  localparam int unsigned DecideCycles = 4 * NumChannels + 16;
  bit first_after_write = 1'b0;
  int unsigned loose_blocks[$];
  bit decide_now[NumChannels];
  bit decide_delay[2][NumChannels];
  bit deciding[NumChannels];
  int unsigned deciding_block[NumChannels];
  bit deciding_closed[NumChannels];
  int unsigned late_owed[NumChannels];
  int unsigned stopped_owed[NumChannels];
  int unsigned late_decisions = 0;
  int unsigned late_closes = 0;

  int unsigned pending_visits = 0;
  bit last_word_now = 1'b0;
  bit flush_now = 1'b0;
  int unsigned overruns_expected = 0;
  int unsigned overruns_seen = 0;
  int unsigned visits_seen = 0;
  int unsigned words_seen = 0;
  int unsigned late_events = 0;
  int unsigned stop_events = 0;
  int unsigned first_visits = 0;
  int unsigned closest = 1_000_000;
  int unsigned next_in_tail = 0;
  int unsigned max_span = 0;
  int unsigned start_stop_same = 0;
  int unsigned rate_writes = 0;
  int unsigned tic_writes = 0;
  int unsigned prev_command_cycle = 0;
  int unsigned prev_command_block = 0;
  int unsigned flushes_since_command = 0;
  bit have_prev_command = 1'b0;

  // Monitor of the outputs of one cycle
  task automatic monitor();
    int unsigned lanes;
    bit done_now;
    int unsigned done_index;
    bit closed_later;
    bit waiting;
    done_now = 1'b0;
    done_index = 0;
    lanes = lanes_of(rate);
    last_word_now = 1'b0;

    // A visit kept at an overrun that did not start is skipped
    if (expected.size() > 0 && expected[0].optional && !visit_valid
        && cycle > blocks_seen[expected[0].block].boundary_cycle + 2) begin
      void'(expected.pop_front());
      pending_visits--;
    end

    // Visit commands and fetches
    check(visit_valid == access.fetch, "fetch strobe without its visit command");
    if (visit_valid) begin
      visit_exp_t head;
      visit_run_t run;
      check(expected.size() > 0, "visit command with no visit expected");
      if (expected.size() > 0) begin
        head = expected.pop_front();
        while (head.optional && head.channel != visit.channel && expected.size() > 0) begin
          head = expected.pop_front();
        end
        if (head.optional && cycle > blocks_seen[head.block].boundary_cycle + 1) begin
          check(0, $sformatf("visit of channel %0d after an overrun skipped it", head.channel));
        end
        check(visit.channel == ChannelW'(head.channel), $sformatf(
              "visit channel %0d, expected %0d", visit.channel, head.channel));
        check(visit.tag == RunTagW'(head.tag), $sformatf(
              "visit tag %0d, expected %0d", visit.tag, head.tag));
        check(visit.first == head.first, $sformatf(
              "visit first %0d, expected %0d", visit.first, head.first));
        check(visit.first_sample == BlockPosW'(head.first_sample), $sformatf(
              "first sample %0d, expected %0d", visit.first_sample, head.first_sample));
        check(visit.tic == head.tic, "visit TIC flag");
        closed_later = head.last && !visit.last && head.block inside {loose_blocks};
        check(visit.last == head.last || head.optional || closed_later, "visit last flag");
        if (head.last && !visit.last && !head.optional) late_closes++;
        check(cycle > blocks_seen[head.block].boundary_cycle, "visit before its boundary");
        check(access.fetch_channel == visit.channel, "fetch channel differs from the visit");
        check(outstanding[visit.channel] == 0, $sformatf(
              "fetch of channel %0d precedes its own write-back", visit.channel));
        if (have_prev_command && prev_command_block != head.block
            && cycle - prev_command_cycle == 2 * VisitClocks + flushes_since_command) begin
          next_in_tail++;
        end
        if (have_prev_command && prev_command_block == head.block) begin
          check(cycle - prev_command_cycle == VisitClocks + flushes_since_command, $sformatf(
                "visits not back to back: %0d cycles apart", cycle - prev_command_cycle));
        end
        if (last_write_cycle[visit.channel] != 0 && cycle - last_write_cycle[visit.channel] < closest) begin
          closest = cycle - last_write_cycle[visit.channel];
        end
        outstanding[visit.channel]++;
        last_fetch_cycle[visit.channel] = cycle;
        have_prev_command = 1'b1;
        prev_command_cycle = cycle;
        prev_command_block = head.block;
        flushes_since_command = 0;
        run.channel = head.channel;
        run.block = head.block;
        run.first_word = head.first_sample / lanes;
        run.next_word = run.first_word;
        run.command_cycle = cycle;
        run.flushes = 0;
        run.started = 1'b0;
        running.push_back(run);
        visits_seen++;
        if (head.first) first_visits++;
      end
    end

    // Lane words
    if (word_valid) begin
      check(running.size() > 0, "lane word outside a visit");
      if (running.size() > 0) begin
        visit_run_t  run;
        int unsigned ring_index;
        run = running[0];
        ring_index = run.block % RingBlocks;
        if (!run.started) begin
          check(cycle == run.command_cycle + VisitLead + run.first_word + run.flushes, $sformatf(
                "first word of channel %0d at %0d cycles after its command",
                run.channel,
                cycle - run.command_cycle
                ));
        end
        check(word.first == (run.next_word == run.first_word), "lane word first flag");
        check(word.last == (run.next_word == VisitClocks - 1), "lane word last flag");
        // Visits still running at an overrun read a bank that is filling again
        for (int lane = 0; lane < int'(lanes) && !blocks_seen[run.block].overwritten; lane++) begin
          check(word.samples[lane] == ring[ring_index][run.next_word*lanes+lane], $sformatf(
                "block %0d word %0d lane %0d sample %h, expected %h",
                run.block,
                run.next_word,
                lane,
                word.samples[lane],
                ring[ring_index][run.next_word*lanes+lane]
                ));
        end
        run.started = 1'b1;
        run.next_word++;
        running[0] = run;
        words_seen++;
        if (word.last) begin
          void'(running.pop_front());
          pending_visits--;
          last_word_now = 1'b1;
          blocks_seen[run.block].last_clock = cycle;
        end
      end
    end else if (running.size() > 0 && running[0].started) begin
      check(0, "gap inside a visit");
    end

    // Write-backs
    if (access.write) begin
      check(outstanding[access.write_channel] > 0, $sformatf(
            "write-back of channel %0d without a visit", access.write_channel));
      if (outstanding[access.write_channel] > 0) outstanding[access.write_channel]--;
      last_write_cycle[access.write_channel] = cycle;
      for (int index = 0; index < running.size(); index++) begin
        check(running[index].channel != access.write_channel, "write-back before the visit ended");
      end
    end

    // Block done
    if (block_done_valid) begin
      check(done_expected.size() > 0, "block done with no block");
      if (done_expected.size() > 0) begin
        int unsigned index;
        index = done_expected.pop_front();
        done_now = 1'b1;
        done_index = index;
        check(block_done.first_sample == blocks_seen[index].first_sample,
              "block done first sample");
        check(block_done.tic == blocks_seen[index].tic, "block done TIC flag");
        for (int item = 0; item < running.size(); item++) begin
          check(running[item].block != index, "block done before its last visit ended");
        end
        check(cycle > blocks_seen[index].boundary_cycle, "block done before its boundary");
        if (blocks_seen[index].listed > 0 && !blocks_seen[index].overrun) begin
          int unsigned span;
          span = blocks_seen[index].last_clock - blocks_seen[index].boundary_cycle + 1;
          if (span > max_span) max_span = span;
          if (mode != "tight") begin
            check(span <= 34 * blocks_seen[index].listed + VisitOverheadMax, $sformatf(
                  "visits of %0d channels took %0d cycles", blocks_seen[index].listed, span));
          end
        end
      end
    end

    // Channel table, two cycles behind the reference
    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      if (decide_delay[1][channel]) begin
        deciding[channel] = 1'b1;
        deciding_block[channel] = blocks_seen.size() - 1;
        deciding_closed[channel] = 1'b0;
      end
      if (deciding[channel]) begin
        if (late_delay[1][channel]) late_owed[channel]++;
        if (stopped_delay[1][channel]) stopped_owed[channel]++;
        waiting = state[channel] == CH_ARMED || state[channel] == CH_STOPPING;
        check(state[channel] == state_delay[1][channel] || waiting, $sformatf(
              "channel %0d state %0d while deciding", channel, state[channel]));
        if (start_late[channel]) begin
          check(late_owed[channel] > 0, $sformatf("channel %0d START_LATE", channel));
          if (late_owed[channel] > 0) late_owed[channel]--;
          if (!late_delay[1][channel]) late_decisions++;
        end
        if (stopped[channel]) begin
          check(stopped_owed[channel] > 0, $sformatf("channel %0d STOPPED", channel));
          if (stopped_owed[channel] > 0) stopped_owed[channel]--;
        end
      end else begin
        check(
            state[channel] == state_delay[1][channel], $sformatf(
            "channel %0d state %0d, expected %0d", channel, state[channel], state_delay[1][channel]
            ));
        check(start_late[channel] == late_delay[1][channel], $sformatf(
              "channel %0d START_LATE", channel));
        check(stopped[channel] == stopped_delay[1][channel], $sformatf(
              "channel %0d STOPPED", channel));
      end
      check(tag[channel] == RunTagW'(tag_delay[1][channel]), $sformatf("channel %0d tag", channel));
      if (start_late[channel]) late_events++;
      if (stopped[channel]) stop_events++;
    end

    // Decisions end with the block's visits and DecideCycles after the
    // boundary, with the pulses of this cycle
    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      if (done_now && deciding[channel] && deciding_block[channel] <= done_index) begin
        deciding_closed[channel] = 1'b1;
      end
      if (deciding[channel] && deciding_closed[channel]
          && cycle >= blocks_seen[deciding_block[channel]].boundary_cycle + DecideCycles) begin
        check(late_owed[channel] == 0 && stopped_owed[channel] == 0, $sformatf(
              "channel %0d decided after its block's visits", channel));
        deciding[channel] = 1'b0;
      end
    end

    if (overrun) overruns_seen++;
    if (flush) begin
      flushes_since_command++;
      if (running.size() > 0 && !running[0].started) begin
        running[0].flushes++;
      end
    end
  endtask

  // Reference step for the stimulus of one cycle
  task automatic reference();
    int unsigned lanes;
    int unsigned block_samples;
    lanes = lanes_of(rate);
    block_samples = VisitClocks * lanes;

    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      late_now[channel] = 1'b0;
      stopped_now[channel] = 1'b0;
      decide_now[channel] = 1'b0;
    end

    if (seek_valid && seek.tag == RunTagW'(ref_tag[seek.channel]) && ref_state[seek.channel] == CH_ARMED) begin
      ref_seek[seek.channel] = 1'b1;
    end

    if (sample_valid) begin
      if (ref_position == 0) begin
        ref_first = ref_count;
        ref_tic_block = 1'b0;
        if (tic_period != 0) begin
          if (ref_tic_count + 1 == tic_period) begin
            ref_tic_count = 0;
            ref_tic_block = 1'b1;
          end else begin
            ref_tic_count++;
          end
        end
      end
      ring[ref_blocks%RingBlocks][ref_position] = sample;
      ref_count++;
      ref_position++;
      if (ref_position == block_samples) begin
        ref_position = 0;
        boundary(block_samples);
      end
    end

    // A strobe in the cycle of a write counts under the old setting
    if (rate_write) begin
      ref_position  = 0;
      ref_tic_count = 0;
      rate_writes++;
      first_after_write = 1'b1;
    end
    if (tic_write) begin
      ref_tic_count = 0;
      tic_writes++;
    end

    if (stop_valid) begin
      if (ref_state[stop_channel] == CH_ARMED) begin
        ref_state[stop_channel]   = CH_STOPPED;
        stopped_now[stop_channel] = 1'b1;
      end else if (ref_state[stop_channel] == CH_RUNNING) begin
        ref_state[stop_channel] = CH_STOPPING;
      end
    end

    if (start_valid) begin
      check(ref_state[start.channel] == CH_STOPPED, "testbench started an active channel");
      ref_state[start.channel] = CH_ARMED;
      ref_tag[start.channel]   = (ref_tag[start.channel] + 1) % 4;
      ref_start[start.channel] = start.start_sample;
      ref_seek[start.channel]  = 1'b0;
    end

    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      state_delay[1][channel] = state_delay[0][channel];
      tag_delay[1][channel] = tag_delay[0][channel];
      late_delay[1][channel] = late_delay[0][channel];
      stopped_delay[1][channel] = stopped_delay[0][channel];
      decide_delay[1][channel] = decide_delay[0][channel];
      decide_delay[0][channel] = decide_now[channel];
      state_delay[0][channel] = ref_state[channel];
      tag_delay[0][channel] = ref_tag[channel];
      late_delay[0][channel] = late_now[channel];
      stopped_delay[0][channel] = stopped_now[channel];
    end
  endtask

  task automatic boundary(input int unsigned block_samples);
    block_info_t info;
    bit late_run;
    int unsigned listed;
    info.first_sample = ref_first;
    info.tic = ref_tic_block;
    info.boundary_cycle = cycle;
    info.last_clock = cycle;
    info.overrun = pending_visits > 0 || last_word_now || flush_now;
    info.overwritten = 1'b0;
    info.listed = 0;
    late_run = info.overrun;

    if (info.overrun) begin
      bit kept;
      visit_exp_t kept_visit;
      overruns_expected++;
      blocks_seen[ref_blocks-1].overwritten = 1'b1;
      kept = 1'b0;
      // Visits not yet commanded are skipped, except one whose command may already be on its way
      while (expected.size() > 0) begin
        visit_exp_t item;
        item = expected.pop_back();
        pending_visits--;
        if (expected.size() == 0) begin
          kept = 1'b1;
          kept_visit = item;
        end
      end
      if (kept) begin
        kept_visit.optional = 1'b1;
        expected.push_back(kept_visit);
        pending_visits++;
      end
      for (int channel = 0; channel < int'(NumChannels); channel++) begin
        if (ref_state[channel] != CH_STOPPED) begin
          ref_state[channel]   = CH_STOPPED;
          stopped_now[channel] = 1'b1;
        end
      end
    end else begin
      for (int channel = 0; channel < int'(NumChannels); channel++) begin
        int unsigned distance;
        distance = ref_start[channel] - ref_first;
        case (ref_state[channel])
          CH_ARMED: begin
            decide_now[channel] = first_after_write;
            if (distance < block_samples && ref_seek[channel]) begin
              ref_state[channel] = CH_RUNNING;
              ref_start[channel] = distance;
            end else if (distance < block_samples || distance >= 32'h8000_0000) begin
              ref_state[channel] = CH_STOPPED;
              late_now[channel]  = 1'b1;
            end
          end
          CH_STOPPING: begin
            ref_state[channel]   = CH_STOPPED;
            stopped_now[channel] = 1'b1;
          end
          default: ;
        endcase
      end
    end

    listed = 0;
    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      if (ref_state[channel] == CH_RUNNING || ref_state[channel] == CH_STOPPING) listed++;
    end
    info.listed = listed;
    for (int channel = 0, count = 0; channel < int'(NumChannels); channel++) begin
      if (ref_state[channel] == CH_RUNNING || ref_state[channel] == CH_STOPPING) begin
        visit_exp_t item;
        bit starting;
        starting = ref_start[channel] < block_samples && ref_seek[channel];
        count++;
        item.channel = channel;
        item.tag = ref_tag[channel];
        item.first = starting;
        item.first_sample = starting ? ref_start[channel] : 0;
        item.tic = ref_tic_block;
        item.last = count == int'(listed);
        item.block = ref_blocks;
        item.optional = 1'b0;
        expected.push_back(item);
        pending_visits++;
        // A channel starts once
        ref_seek[channel]  = 1'b0;
        ref_start[channel] = 32'hFFFF_FFFF;
      end
    end
    if (first_after_write) loose_blocks.push_back(ref_blocks);
    first_after_write = 1'b0;
    blocks_seen.push_back(info);
    done_expected.push_back(ref_blocks);
    ref_blocks++;
    if (late_run) begin
      // nothing else: the block after an overrun has no visits
    end
  endtask

  // Stimulus
  int unsigned strobe_wait = 0;
  int unsigned hold_until = 0;
  bit fast = 1'b0;
  int unsigned seek_at[NumChannels];
  int unsigned stop_at = 0;
  int unsigned churn_next = 0;
  int unsigned start_queue[$];
  int unsigned aligned_channel = 0;
  bit aligned_start = 1'b0;
  bit aligned_stop = 1'b0;

  function automatic int unsigned spread(input int unsigned index);
    if (channels >= NumChannels) return index;
    return (index * NumChannels) / channels + (NumChannels / channels) / 2;
  endfunction

  task automatic plan();
    int unsigned lanes;
    int unsigned block_samples;
    bit boundary_next;
    lanes = lanes_of(rate);
    block_samples = VisitClocks * lanes;

    sample_valid = 1'b0;
    start_valid = 1'b0;
    stop_valid = 1'b0;
    seek_valid = 1'b0;
    rate_write = 1'b0;
    tic_write = 1'b0;

    // Cut clock after a visit's last word
    flush = last_word_now && ($urandom_range(99) < cut_percent);

    // Strobes
    if (strobe_wait > 0) strobe_wait--;
    if (strobe_wait == 0) begin
      if (mode == "tight" && ref_position == block_samples - 1) begin
        // The last strobe of a block waits until the block before has no visit left,
        // and then a few cycles more
        if (pending_visits == 0 && !last_word_now && !flush && blocks_seen.size() > 0) begin
          if (hold_until == 0) hold_until = cycle + 1 + $urandom_range(14);
          if (cycle >= hold_until) begin
            sample_valid = 1'b1;
            hold_until   = 0;
          end
        end else if (blocks_seen.size() == 0) begin
          sample_valid = 1'b1;
        end
      end else begin
        sample_valid = 1'b1;
      end
      if (sample_valid) begin
        sample = SampleW'($urandom);
        strobe_wait = fast ? 1 : period_of(rate);
      end
    end
    boundary_next = sample_valid && ref_position == block_samples - 1;

    // RATE writes while no channel is active, and TIC_PERIOD writes
    if (mode == "churn" && $urandom_range(999) == 0) begin
      bit idle;
      idle = 1'b1;
      for (int channel = 0; channel < int'(NumChannels); channel++) begin
        if (ref_state[channel] != CH_STOPPED || state[channel] != CH_STOPPED) idle = 1'b0;
      end
      rate_write = idle;
      tic_write  = !idle;
      // With +rate_change a RATE write outside a strobe cycle also moves the rate
      if (rate_write && rate_change && !sample_valid) begin
        rate = rate == RATE_2M046 ? RATE_4M092 : RATE_2M046;
        strobe_wait = period_of(rate);
      end
      // With +rate_starts a channel is started right behind the RATE write,
      // before the restarted block has its first sample
      if (rate_write && rate_starts && stop_at == 0) begin
        start_queue.push_back($urandom_range(NumChannels - 1));
      end
    end

    // Seeks finish, one a cycle, a later one moves to the next cycle
    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      if (seek_at[channel] == cycle + 1 && ref_state[channel] == CH_ARMED) begin
        if (seek_valid) begin
          seek_at[channel]++;
        end else begin
          seek_valid = 1'b1;
          seek.channel = ChannelW'(channel);
          seek.tag = RunTagW'(ref_tag[channel]);
        end
      end
    end

    // Scenario commands, one command of each kind a cycle
    if (start_queue.size() > 0) begin
      int unsigned channel;
      channel = start_queue[0];
      // Ctrl starts a channel only once the sequencer shows it stopped
      if (ref_state[channel] == CH_STOPPED && state[channel] == CH_STOPPED
          && !(aligned_start && !boundary_next)) begin
        int unsigned choice;
        void'(start_queue.pop_front());
        start_valid = 1'b1;
        start.channel = ChannelW'(channel);
        choice = $urandom_range(99);
        seek_at[channel] = cycle + 4 + $urandom_range(60);
        if (mode == "churn" && choice < 15) begin
          // Already passed
          start.start_sample = ref_count - 1 - $urandom_range(3 * block_samples);
        end else if (mode == "churn" && choice < 30) begin
          // In the next block, with the seek finishing too late
          start.start_sample = ref_first + block_samples + $urandom_range(block_samples - 1);
          seek_at[channel]   = cycle + 4 * VisitClocks * period_of(rate) * lanes;
        end else if (mode == "churn" && choice < 50) begin
          // First sample of a block
          start.start_sample = ref_first + (2 + $urandom_range(1)) * block_samples;
        end else if (mode == "churn" && choice < 60) begin
          // Start sample in the block now filling, so it runs from its boundary if the seek is done
          start.start_sample = ref_count + $urandom_range(block_samples - ref_position - 1);
          seek_at[channel]   = cycle + 4;
        end else begin
          start.start_sample = ref_count + block_samples + $urandom_range(2 * block_samples);
        end
        aligned_start = 1'b0;
      end
    end

    if (mode == "churn" && cycle >= churn_next && blocks_seen.size() < blocks) begin
      int unsigned channel;
      churn_next = cycle + 50 + $urandom_range(400);
      channel = $urandom_range(NumChannels - 1);
      aligned_start = $urandom_range(5) == 0;
      if (ref_state[channel] == CH_STOPPED) begin
        start_queue.push_back(channel);
      end else begin
        aligned_channel = channel;
        aligned_stop = 1'b1;
      end
    end

    // Stop of an armed channel in the boundary cycle that starts it
    if (mode == "churn" && boundary_next && $urandom_range(1) == 0) begin
      for (int channel = 0; channel < int'(NumChannels); channel++) begin
        if (ref_state[channel] == CH_ARMED && ref_seek[channel] && ref_start[channel] - ref_first < block_samples
            && !stop_valid) begin
          stop_valid   = 1'b1;
          stop_channel = ChannelW'(channel);
          start_stop_same++;
        end
      end
    end

    if (aligned_stop && !stop_valid && (boundary_next || $urandom_range(3) == 0)) begin
      stop_valid   = 1'b1;
      stop_channel = ChannelW'(aligned_channel);
      aligned_stop = 1'b0;
    end

    // Stop everything near the end
    if (blocks_seen.size() == blocks && stop_at == 0) begin
      stop_at = cycle;
      start_queue.delete();
    end
    if (stop_at != 0 && cycle >= stop_at && cycle < stop_at + NumChannels && !stop_valid) begin
      stop_valid   = 1'b1;
      stop_channel = ChannelW'(cycle - stop_at);
    end

    // Overrun: back to spaced strobes and two new starts once it is reported
    if (mode == "overrun" && fast && overruns_expected > 0) begin
      fast = 1'b0;
      start_queue.push_back(1);
      start_queue.push_back(2);
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "steady";
    if (!$value$plusargs("channels=%d", channels)) channels = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 20;
    if (!$value$plusargs("cut=%d", cut_percent)) cut_percent = 50;
    if (!$value$plusargs("rate=%d", rate_arg)) rate_arg = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rate_change=%d", rate_change)) rate_change = 0;
    if (!$value$plusargs("rate_starts=%d", rate_starts)) rate_starts = 0;
    void'($urandom(seed));
    rate = trk_rate_e'(rate_arg);
    tic_period = 3;
    fast = mode == "tight" || mode == "overrun";
    if (channels > NumChannels) channels = NumChannels;

    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      ref_state[channel] = CH_STOPPED;
      ref_tag[channel] = 0;
      ref_start[channel] = 32'hFFFF_FFFF;
      ref_seek[channel] = 1'b0;
      outstanding[channel] = 0;
      last_fetch_cycle[channel] = 0;
      last_write_cycle[channel] = 0;
      seek_at[channel] = 0;
      for (int stage = 0; stage < 2; stage++) begin
        state_delay[stage][channel] = CH_STOPPED;
        tag_delay[stage][channel] = 0;
        late_delay[stage][channel] = 1'b0;
        stopped_delay[stage][channel] = 1'b0;
        decide_delay[stage][channel] = 1'b0;
      end
      deciding[channel] = 1'b0;
      deciding_closed[channel] = 1'b0;
      late_owed[channel] = 0;
      stopped_owed[channel] = 0;
    end
    for (int index = 0; index < int'(channels); index++) begin
      if (mode != "churn") start_queue.push_back(spread(index));
    end

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    while (stop_at == 0 || cycle < stop_at + NumChannels + 3 * VisitClocks * 40 * 2) begin
      @(negedge clk);
      cycle++;
      monitor();
      reference();
      @(posedge clk);
      #1;
      flush_now = 1'b0;
      plan();
      flush_now = flush;
      if (cycle > 4_000_000) begin
        $display("TEST FAILED: watchdog");
        $fatal(1);
      end
    end

    // Everything ended
    check(expected.size() == 0, $sformatf("%0d visits never commanded", expected.size()));
    check(running.size() == 0, "a visit never ended");
    check(done_expected.size() == 0, $sformatf("%0d blocks without block done", done_expected.size()
          ));
    check(overruns_seen == overruns_expected, $sformatf(
          "%0d overruns, expected %0d", overruns_seen, overruns_expected));
    check(overrun_seen == (overruns_expected > 0), "sticky overrun flag");
    check(sample_count == SampleCountW'(ref_count), "sample count");
    check(block_count == SampleCountW'(ref_blocks), "block count");
    for (int channel = 0; channel < int'(NumChannels); channel++) begin
      check(outstanding[channel] == 0, $sformatf("channel %0d never written back", channel));
      check(state[channel] == CH_STOPPED, $sformatf("channel %0d not stopped at the end", channel));
      check(late_owed[channel] == 0 && stopped_owed[channel] == 0, $sformatf(
            "channel %0d never decided", channel));
    end
    check(visits_seen > 0, "no visit seen");
    if (mode == "tight")
      check(next_in_tail > 0, "no block's visits followed the block before back to back");
    if (mode == "churn")
      check(late_events > 0 && first_visits > 0, "churn without a late or a started channel");

    $display("blocks %0d, visits %0d, first visits %0d, words %0d, START_LATE %0d, STOPPED %0d",
             ref_blocks, visits_seen, first_visits, words_seen, late_events, stop_events);
    $display(
        "overruns %0d, longest block of visits %0d cycles, first visits right after the block before %0d",
        overruns_seen, max_span, next_in_tail);
    $display("START_LATE after the reference's cycle %0d, last visits sent with last = 0 %0d",
             late_decisions, late_closes);
    $display("RATE writes %0d, TIC_PERIOD writes %0d", rate_writes, tic_writes);
    $display("stops in the boundary cycle that starts the channel %0d", start_stop_same);
    $display("shortest time from a write-back to the same channel's next fetch %0d cycles",
             closest);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
