// Epoch processing of the tracking engine
//
// Corr writes each epoch record into the record RAM and we queue its channel.
// Records are then taken in queue order, one at a time: we read the record and
// the channel's sync state, run bit sync or apply a secondary search result, wipe
// the secondary chip, and run the position, the coherent interval and the data
// bits on them, send what closed and write the state back. A full sign window goes
// to the background matcher, whose result waits for the channel's next record.

`include "mrj_assert.svh"

module mrj_trk_sync
  import mrj_trk_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic             [NumChannels-1:0][RunTagW-1:0] tags_i,
    input  logic                                            chan_start_valid_i,
    output logic                                            chan_start_ready_o,
    input  trk_chan_start_t                                 chan_start_i,
    input  logic                                            record_valid_i,
    output logic                                            record_ready_o,
    input  trk_record_t                                     record_i,
    output logic                                            interval_valid_o,
    input  logic                                            interval_ready_i,
    output trk_interval_t                                   interval_o,
    output logic                                            data_valid_o,
    output trk_data_word_t                                  data_o,
    output logic                                            status_valid_o,
    input  logic                                            status_ready_i,
    output trk_sync_status_t                                status_o,
    input  logic                                            code_valid_i,
    output logic                                            code_ready_o,
    input  trk_code_access_t                                code_i,
    output logic                                            code_rvalid_o,
    output logic             [   ApbDataW-1:0]              code_rdata_o
);

  localparam int unsigned RecordW = $bits(trk_record_t);
  localparam int unsigned StateW = $bits(trk_sync_chan_t);
  localparam logic [HistW-1:0] HistFull = '1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_READ,
    S_LOAD,
    S_CHECK,
    S_INDEX,
    S_PLACE,
    S_COH,
    S_CHIP,
    S_CHIP_LOAD,
    S_WIPE,
    S_UPDATE,
    S_WRITE,
    S_SEND
  } step_e;

  step_e step_q;
  step_e step_d;
  logic alive_q;

  // Record intake
  logic record_take;
  logic record_accept;
  logic record_overrun;
  logic [NumChannels-1:0] pending_q;
  logic [NumChannels-1:0] overrun_q;
  logic [NumChannels-1:0][RunTagW-1:0] overrun_tag_q;
  logic queue_valid;
  logic [ChannelW-1:0] queue_channel;
  logic queue_pop;
  logic [RecordW-1:0] record_rdata;

  // Processing
  logic [ChannelW-1:0] channel_q;
  trk_record_t record_q;
  trk_sync_chan_t work_q;
  trk_sync_chan_t work_d;
  trk_sync_chan_t start_word;
  logic [StateW-1:0] state_rdata;
  logic state_req;
  logic state_we;
  logic [ChannelW-1:0] state_addr;
  logic [StateW-1:0] state_wdata;
  logic start_take;
  logic killed_q;
  logic stale_q;
  logic consecutive_q;
  logic sec_mode_q;
  logic bit_mode_q;
  logic pilot_q;
  logic [SecLenW-1:0] period_q;
  logic [SecLenW-1:0] offset_q;
  logic overrun_seen_q;
  logic [RunTagW-1:0] overrun_seen_tag_q;
  logic bit_sync_event_q;
  logic bit_sync_event_d;

  // Secondary search and wipe-off
  logic [NumChannels-1:0] search_open;
  logic [NumChannels-1:0] search_done;
  logic search_wait;
  logic result_read;
  logic result_open_q;
  trk_sync_result_t search_result;
  trk_sync_result_t result_q;
  logic sec_found_q;
  logic sec_sync_event_q;
  logic sec_sync_event_d;
  logic snapshot_q;
  logic snapshot_d;
  logic snap_valid;
  trk_sync_snap_t snap;
  logic chip_req;
  logic [SecWordAddrW-1:0] chip_addr;
  logic [ApbDataW-1:0] code_rdata;
  logic match_req;
  logic [SecWordAddrW-1:0] match_addr;
  logic match_gnt;
  logic [ApbDataW-1:0] chip_word_q;
  logic wipe_negate;
  logic complement_q;

  // Serial remainder
  logic mod_start;
  logic [EpochW-1:0] mod_dividend;
  logic [SecLenW-1:0] mod_modulus;
  logic mod_busy;
  logic mod_done;
  logic [SecLenW-1:0] mod_remainder;

  // Outputs
  logic interval_valid_q;
  logic [EpochsW-1:0] interval_epochs_q;
  logic interval_four_quadrant_q;
  logic interval_from_open_q;
  logic data_pending_q;
  logic [DataBits-1:0] data_bits_q;
  logic status_valid_q;
  trk_sync_status_t status_q;
  trk_int_iq_t [NumTaps-1:0] record_sums;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Record RAM and epoch queue
  assign record_ready_o = alive_q && (step_q != S_READ);
  assign record_take = record_valid_i && record_ready_o;
  assign record_overrun = record_take && pending_q[record_i.channel];
  assign record_accept = record_take && !pending_q[record_i.channel];

  mrj_trk_ram_wide #(
      .Words(NumChannels),
      .Width(RecordW)
  ) u_record_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (record_accept || (step_q == S_READ)),
      .we_i   (record_accept),
      .addr_i (record_accept ? record_i.channel : channel_q),
      .wdata_i(record_i),
      .rdata_o(record_rdata)
  );

  mrj_trk_sync_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (record_accept),
      .push_channel_i(record_i.channel),
      .pop_i         (queue_pop),
      .valid_o       (queue_valid),
      .channel_o     (queue_channel)
  );

  // The record of a channel whose search has not finished waits at the head
  assign search_wait = search_open[queue_channel] && !search_done[queue_channel];
  assign queue_pop   = (step_q == S_IDLE) && queue_valid && !search_wait;

  // A record is taken when its read is issued, and the intake waits in that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q          <= '0;
      overrun_q          <= '0;
      overrun_tag_q      <= '0;
      overrun_seen_q     <= 1'b0;
      overrun_seen_tag_q <= '0;
    end else begin
      if (record_accept) begin
        pending_q[record_i.channel] <= 1'b1;
      end
      if (record_overrun) begin
        overrun_q[record_i.channel]     <= 1'b1;
        overrun_tag_q[record_i.channel] <= record_i.tag;
      end
      if (step_q == S_READ) begin
        pending_q[channel_q] <= 1'b0;
        overrun_q[channel_q] <= 1'b0;
        overrun_seen_q       <= overrun_q[channel_q];
        overrun_seen_tag_q   <= overrun_tag_q[channel_q];
      end
    end
  end

  // Sync state RAM
  always_comb begin
    start_word                = '0;
    start_word.cfg.tag        = chan_start_i.tag;
    start_word.cfg.component  = chan_start_i.cfg.component;
    start_word.cfg.bit_len    = chan_start_i.cfg.bit_len;
    start_word.cfg.coh_epochs = chan_start_i.cfg.coh_epochs;
    start_word.cfg.bit_count  = chan_start_i.cfg.bit_count;
    start_word.cfg.bit_margin = chan_start_i.cfg.bit_margin;
    start_word.cfg.sec_len    = chan_start_i.cfg.sec_len;
    start_word.cfg.sec_slot   = chan_start_i.cfg.sec_slot;
    start_word.cfg.sec_errors = chan_start_i.cfg.sec_errors;
  end

  assign chan_start_ready_o = alive_q && (step_q != S_READ) && (step_q != S_WRITE);
  assign start_take = chan_start_valid_i && chan_start_ready_o;

  always_comb begin
    state_req   = 1'b0;
    state_we    = 1'b0;
    state_addr  = channel_q;
    state_wdata = work_q;
    if (step_q == S_READ) begin
      state_req = 1'b1;
    end else if (step_q == S_WRITE) begin
      state_req = !stale_q && !killed_q;
      state_we  = 1'b1;
    end else if (start_take) begin
      state_req   = 1'b1;
      state_we    = 1'b1;
      state_addr  = chan_start_i.channel;
      state_wdata = start_word;
    end
  end

  mrj_trk_ram_wide #(
      .Words(NumChannels),
      .Width(StateW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (state_req),
      .we_i   (state_we),
      .addr_i (state_addr),
      .wdata_i(state_wdata),
      .rdata_o(state_rdata)
  );

  // A start of the channel in flight keeps its old-run state out of the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= 1'b0;
    end else if (step_q == S_READ) begin
      killed_q <= 1'b0;
    end else if (start_take && chan_start_i.channel == channel_q) begin
      killed_q <= 1'b1;
    end
  end

  mrj_trk_sync_mod u_mod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (mod_start),
      .dividend_i (mod_dividend),
      .modulus_i  (mod_modulus),
      .busy_o     (mod_busy),
      .done_o     (mod_done),
      .remainder_o(mod_remainder)
  );

  // Record sums at interval width
  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_extend
    assign record_sums[tap].i = IntervalW'(record_q.sums[tap].i);
    assign record_sums[tap].q = IntervalW'(record_q.sums[tap].q);
  end

  // Record check
  logic check_sec_mode;
  logic check_pilot;
  logic check_bit_mode;
  logic check_tracks_pos;
  logic check_stale;
  logic check_consecutive;
  logic [SecLenW-1:0] check_period;
  logic [EpochW-1:0] check_difference;

  always_comb begin
    check_sec_mode = (work_q.cfg.sec_len != '0);
    check_pilot = (work_q.cfg.component == COMP_PILOT);
    check_bit_mode = !check_sec_mode && !check_pilot && (work_q.cfg.bit_len > BitLenW'(1));
    if (check_sec_mode) begin
      check_period = work_q.cfg.sec_len;
    end else if (check_bit_mode) begin
      check_period = SecLenW'(work_q.cfg.bit_len);
    end else if (check_pilot) begin
      check_period = SecLenW'(work_q.cfg.coh_epochs);
    end else begin
      check_period = SecLenW'(1);
    end
    check_tracks_pos = work_q.aligned || check_bit_mode || (result_open_q && result_q.found);
    check_stale = (record_q.tag != tags_i[channel_q]) || (record_q.tag != work_q.cfg.tag);
    check_consecutive = work_q.prev_valid && (record_q.epoch == work_q.prev_epoch + 1'b1);
    check_difference = work_q.prev_valid ? record_q.epoch - work_q.prev_epoch : record_q.epoch;
  end

  // Position. We advance pos by one for a consecutive record and by the
  // remainder of the epoch difference after a gap, rather than from the first
  // aligned epoch. The two differ only across the 2^32 wrap of the epoch count.
  logic [SecLenW:0] place_sum;
  logic [SecLenW-1:0] place_index;
  logic [BitLenW-1:0] place_bit_index;
  logic [BitLenW:0] place_shifted;
  logic place_need_coh;
  logic [EpochsW-1:0] place_coh_next;

  always_comb begin
    place_sum = {2'b00, work_q.pos} + {1'b0, offset_q};
    place_index = (place_sum >= {1'b0, period_q}) ? SecLenW'(place_sum - {1'b0, period_q})
                                                  : SecLenW'(place_sum);
    place_bit_index = BitLenW'(place_index);
    place_shifted = {1'b0, place_bit_index} - {1'b0, work_q.hist_best};
    if (place_bit_index < work_q.hist_best) begin
      place_shifted = place_shifted + {1'b0, work_q.cfg.bit_len};
    end
    place_coh_next = work_q.coh_pos + 1'b1;
    if (place_coh_next == work_q.cfg.coh_epochs) begin
      place_coh_next = '0;
    end
  end

  // Record update. Only one histogram bin changes a record, so we keep the
  // largest bin, its index and the runner-up up to date instead of comparing
  // every bin after each record.
  logic update_sign;
  logic update_close;
  logic update_bit;
  logic update_bit_open;
  logic update_word_full;
  logic update_count;
  logic update_declare;
  logic [BitLenW-1:0] update_bin;
  logic [HistW-1:0] update_bin_old;
  logic [HistW-1:0] update_bin_new;
  logic [SecCountW:0] update_window_width;
  logic signed [BitSumW-1:0] update_bit_sum;
  logic [HistW-1:0] update_max;
  logic [HistW-1:0] update_second;
  logic [BitLenW-1:0] update_best;
  trk_int_iq_t [NumTaps-1:0] update_open;
  trk_int_iq_t [NumTaps-1:0] update_base;
  logic [NumTaps-1:0][IntervalW:0] update_carry_i;
  logic [NumTaps-1:0][IntervalW:0] update_carry_q;
  logic signed [BitSumW-1:0] update_bit_base;
  logic [BitSumW:0] update_bit_carry;

  always_comb begin
    update_sign = record_q.sums[TAP_P].i[CorrW-1];
    update_close = (work_q.coh_pos == work_q.cfg.coh_epochs - 1'b1) ||
        (SecLenW'(work_q.pos) == period_q - 1'b1);
    // A wiped record holds the complement of its sums, and the missing one enters
    // each adder as the carry below an extra low bit
    for (int tap = 0; tap < NumTaps; tap++) begin
      update_base[tap] = (work_q.open_epochs != '0) ? work_q.open.sums[tap] : '0;
      update_carry_i[tap] = {update_base[tap].i, 1'b1} + {record_sums[tap].i, complement_q};
      update_carry_q[tap] = {update_base[tap].q, 1'b1} + {record_sums[tap].q, complement_q};
      update_open[tap].i = update_carry_i[tap][IntervalW:1];
      update_open[tap].q = update_carry_q[tap][IntervalW:1];
    end

    update_bit_open = (work_q.pos == '0) || work_q.bit_open;
    update_bit_base = (work_q.pos != '0) ? work_q.bit_sum : '0;
    update_bit_carry = {update_bit_base, 1'b1} + {BitSumW'(record_sums[TAP_P].i), complement_q};
    update_bit_sum = update_bit_carry[BitSumW:1];
    update_bit = update_bit_sum[BitSumW-1];
    update_word_full = (work_q.word_bits == WordBitsW'(DataBits - 1));

    update_count = bit_mode_q && !work_q.aligned && !work_q.declared && consecutive_q &&
        (update_sign != work_q.prev_sign);
    update_bin = BitLenW'(work_q.pos);
    update_bin_old = '0;
    for (int bin = 0; bin < MaxBitEpochs; bin++) begin
      if (update_bin == BitLenW'(bin)) begin
        update_bin_old = work_q.open.hist.counts[bin];
      end
    end
    update_bin_new = (update_bin_old == HistFull) ? update_bin_old : update_bin_old + 1'b1;
    update_max = work_q.hist_max;
    update_second = work_q.hist_second;
    update_best = work_q.hist_best;
    if (update_bin == work_q.hist_best) begin
      update_max = update_bin_new;
    end else if (update_bin_new > work_q.hist_max) begin
      update_max    = update_bin_new;
      update_best   = update_bin;
      update_second = work_q.hist_max;
    end else if (update_bin_new == work_q.hist_max) begin
      update_second = work_q.hist_max;
      if (update_bin < work_q.hist_best) begin
        update_best = update_bin;
      end
    end else if (update_bin_new > work_q.hist_second) begin
      update_second = update_bin_new;
    end
    update_declare = (update_max >= work_q.cfg.bit_count) &&
        (update_max - update_second >= work_q.cfg.bit_margin);

    update_window_width = (work_q.cfg.sec_len < SecLenW'(SecWindowMax)) ?
        (SecCountW + 1)'(work_q.cfg.sec_len) : (SecCountW + 1)'(SecWindowMax);
  end

  // Step sequence
  always_comb begin
    step_d = step_q;
    work_d = work_q;
    mod_start = 1'b0;
    mod_dividend = check_difference;
    mod_modulus = check_period;
    bit_sync_event_d = bit_sync_event_q;
    sec_sync_event_d = sec_sync_event_q;
    snapshot_d = snapshot_q;
    place_need_coh = 1'b0;

    unique case (step_q)
      S_IDLE: begin
        if (queue_pop) begin
          step_d = S_READ;
        end
      end

      S_READ: step_d = S_LOAD;

      S_LOAD: begin
        work_d = trk_sync_chan_t'(state_rdata);
        step_d = S_CHECK;
      end

      S_CHECK: begin
        bit_sync_event_d = 1'b0;
        sec_sync_event_d = 1'b0;
        snapshot_d = 1'b0;
        if (check_sec_mode && result_open_q && result_q.found) begin
          work_d.pos = result_q.last_pos;
        end
        if (check_stale) begin
          step_d = S_UPDATE;
        end else if (check_tracks_pos && !check_consecutive) begin
          mod_start = 1'b1;
          step_d = S_INDEX;
        end else begin
          step_d = S_PLACE;
        end
      end

      S_INDEX: begin
        if (mod_done) begin
          step_d = S_PLACE;
        end
      end

      S_PLACE: begin
        if (!consecutive_q) begin
          work_d.open_epochs  = '0;
          work_d.bit_open     = 1'b0;
          work_d.window       = '0;
          work_d.window_count = '0;
        end
        if (work_q.aligned) begin
          work_d.pos = SecPosW'(place_index);
          if (!consecutive_q) begin
            place_need_coh = 1'b1;
          end else if (place_index == '0) begin
            work_d.coh_pos = '0;
          end else begin
            work_d.coh_pos = place_coh_next;
          end
        end else if (bit_mode_q) begin
          work_d.pos = SecPosW'(place_index);
          if (work_q.declared) begin
            work_d.pos = SecPosW'(place_shifted);
            work_d.aligned = 1'b1;
            work_d.bit_sync = 1'b1;
            work_d.declared = 1'b0;
            bit_sync_event_d = 1'b1;
            place_need_coh = 1'b1;
          end
        end else if (sec_found_q) begin
          work_d.pos = SecPosW'(place_index);
          work_d.aligned = 1'b1;
          work_d.sec_sync = 1'b1;
          work_d.inverted = result_q.inverted;
          sec_sync_event_d = 1'b1;
          place_need_coh = 1'b1;
        end else if (!sec_mode_q) begin
          work_d.aligned = 1'b1;
          work_d.pos = '0;
          work_d.coh_pos = '0;
        end
        mod_dividend = EpochW'(work_d.pos);
        mod_modulus  = SecLenW'(work_q.cfg.coh_epochs);
        if (place_need_coh) begin
          mod_start = 1'b1;
          step_d = S_COH;
        end else begin
          step_d = (sec_mode_q && work_d.aligned) ? S_CHIP : S_UPDATE;
        end
      end

      S_COH: begin
        if (mod_done) begin
          work_d.coh_pos = EpochsW'(mod_remainder);
          step_d = sec_mode_q ? S_CHIP : S_UPDATE;
        end
      end

      S_CHIP: step_d = S_CHIP_LOAD;

      S_CHIP_LOAD: step_d = S_WIPE;

      S_WIPE: step_d = S_UPDATE;

      S_UPDATE: begin
        if (!stale_q) begin
          if (work_q.aligned) begin
            work_d.open.sums   = update_open;
            work_d.open_epochs = update_close ? '0 : work_q.open_epochs + 1'b1;
          end

          if (work_q.aligned && !pilot_q) begin
            work_d.bit_sum  = update_bit_sum;
            work_d.bit_open = update_bit_open;
            if (SecLenW'(work_q.pos) == period_q - 1'b1) begin
              work_d.bit_open = 1'b0;
              if (update_bit_open) begin
                work_d.word[work_q.word_bits] = update_bit;
                work_d.word_bits = work_q.word_bits + 1'b1;
                if (update_word_full) begin
                  work_d.word = '0;
                end
              end
            end
          end

          if (update_count) begin
            for (int bin = 0; bin < MaxBitEpochs; bin++) begin
              if (update_bin == BitLenW'(bin)) begin
                work_d.open.hist.counts[bin] = update_bin_new;
              end
            end
            work_d.hist_max = update_max;
            work_d.hist_best = update_best;
            work_d.hist_second = update_second;
            work_d.declared = update_declare;
          end

          if (sec_mode_q && !work_q.aligned) begin
            work_d.window = {work_q.window[SecWindowMax-2:0], update_sign};
            work_d.window_count = work_q.window_count + 1'b1;
            if ((SecCountW + 1)'(work_q.window_count) + 1'b1 == update_window_width) begin
              work_d.window_count = '0;
              snapshot_d = 1'b1;
            end
          end

          work_d.prev_valid = 1'b1;
          work_d.prev_epoch = record_q.epoch;
          work_d.prev_sign  = update_sign;
        end
        step_d = S_WRITE;
      end

      S_WRITE: step_d = S_SEND;

      S_SEND: begin
        if (!interval_valid_o && !status_valid_o) begin
          step_d = S_IDLE;
        end
      end

      default: step_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= S_IDLE;
      channel_q <= '0;
      bit_sync_event_q <= 1'b0;
      sec_sync_event_q <= 1'b0;
      snapshot_q <= 1'b0;
    end else begin
      step_q <= step_d;
      bit_sync_event_q <= bit_sync_event_d;
      sec_sync_event_q <= sec_sync_event_d;
      snapshot_q <= snapshot_d;
      if (queue_pop) begin
        channel_q <= queue_channel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    work_q <= work_d;
    if (step_q == S_LOAD) begin
      record_q <= trk_record_t'(record_rdata);
      result_q <= search_result;
    end
    if (step_q == S_READ) begin
      result_open_q <= result_read;
    end
    if (step_q == S_CHIP_LOAD) begin
      chip_word_q <= code_rdata;
    end
    if (step_q == S_CHECK) begin
      complement_q <= 1'b0;
      sec_found_q  <= check_sec_mode && result_open_q && result_q.found;
    end
    if (step_q == S_WIPE) begin
      complement_q <= wipe_negate;
      for (int tap = 0; tap < NumTaps; tap++) begin
        record_q.sums[tap].i <= wipe_negate ? ~record_q.sums[tap].i : record_q.sums[tap].i;
        record_q.sums[tap].q <= wipe_negate ? ~record_q.sums[tap].q : record_q.sums[tap].q;
      end
    end
    if (step_q == S_CHECK) begin
      stale_q       <= check_stale;
      consecutive_q <= check_consecutive;
      sec_mode_q    <= check_sec_mode;
      bit_mode_q    <= check_bit_mode;
      pilot_q       <= check_pilot;
      period_q      <= check_period;
      offset_q      <= (check_consecutive && check_period != SecLenW'(1)) ? SecLenW'(1) : '0;
    end
    if (step_q == S_INDEX && mod_done) begin
      offset_q <= mod_remainder;
    end
  end

  // Interval, data word and status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_valid_q <= 1'b0;
      data_pending_q   <= 1'b0;
      status_valid_q   <= 1'b0;
    end else begin
      if (interval_valid_q && interval_ready_i) begin
        interval_valid_q <= 1'b0;
      end
      if (status_valid_q && status_ready_i) begin
        status_valid_q <= 1'b0;
      end
      if (step_q == S_WRITE) begin
        data_pending_q <= 1'b0;
      end
      if (step_q == S_UPDATE) begin
        interval_valid_q <= !stale_q && (!work_q.aligned || update_close);
        data_pending_q <= !stale_q && work_q.aligned && !pilot_q && update_bit_open &&
            update_word_full && (SecLenW'(work_q.pos) == period_q - 1'b1);
        status_valid_q <= (!stale_q && (bit_sync_event_q || sec_sync_event_q)) ||
            (overrun_seen_q && overrun_seen_tag_q == work_q.cfg.tag);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == S_UPDATE) begin
      interval_epochs_q <= work_q.aligned ? work_q.open_epochs + 1'b1 : EpochsW'(1);
      interval_four_quadrant_q <= work_q.aligned && pilot_q;
      interval_from_open_q <= work_q.aligned;
      data_bits_q <= work_q.word;
      data_bits_q[work_q.word_bits] <= update_bit;
      status_q.channel <= channel_q;
      status_q.tag <= work_q.cfg.tag;
      status_q.bit_sync <= work_q.bit_sync;
      status_q.sec_sync <= work_q.sec_sync;
      status_q.inverted <= work_q.inverted;
      status_q.ev_bit_sync <= !stale_q && bit_sync_event_q;
      status_q.ev_sec_sync <= !stale_q && sec_sync_event_q;
      status_q.ev_record_overrun <= overrun_seen_q && (overrun_seen_tag_q == work_q.cfg.tag);
    end
  end

  // A closed interval's sums stay in the state word, where they count for
  // nothing once open_epochs is 0
  assign interval_valid_o         = interval_valid_q;
  assign interval_o.channel       = channel_q;
  assign interval_o.tag           = record_q.tag;
  assign interval_o.last_epoch    = record_q.epoch;
  assign interval_o.epochs        = interval_epochs_q;
  assign interval_o.four_quadrant = interval_four_quadrant_q;
  assign interval_o.stamp         = record_q.stamp;
  assign interval_o.sums          = interval_from_open_q ? work_q.open.sums : record_sums;

  assign data_valid_o             = data_pending_q && (step_q == S_WRITE);
  assign data_o.channel           = channel_q;
  assign data_o.tag               = record_q.tag;
  assign data_o.epoch             = record_q.epoch;
  assign data_o.bits              = data_bits_q;

  assign status_valid_o           = status_valid_q;
  assign status_o                 = status_q;

  // Secondary search
  assign result_read              = (step_q == S_READ) && search_open[channel_q];
  assign snap_valid               = (step_q == S_WRITE) && snapshot_q && !stale_q && !killed_q;
  assign snap.window              = work_q.window;
  assign snap.len_minus_one       = SecPosW'(work_q.cfg.sec_len - 1'b1);
  assign snap.slot                = work_q.cfg.sec_slot;
  assign snap.errors              = work_q.cfg.sec_errors;

  mrj_trk_sync_match u_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_take),
      .start_channel_i (chan_start_i.channel),
      .snap_valid_i    (snap_valid),
      .snap_channel_i  (channel_q),
      .snap_i          (snap),
      .result_read_i   (result_read),
      .result_channel_i(channel_q),
      .result_o        (search_result),
      .open_o          (search_open),
      .done_o          (search_done),
      .code_req_o      (match_req),
      .code_addr_o     (match_addr),
      .code_gnt_i      (match_gnt),
      .code_rdata_i    (code_rdata)
  );

  // Secondary chip of the record, times the polarity
  assign wipe_negate = work_q.inverted ^ chip_word_q[work_q.pos[4:0]];

  assign chip_req = (step_q == S_CHIP);
  assign chip_addr = {work_q.cfg.sec_slot, work_q.pos[SecPosW-1:5]};

  mrj_trk_sync_seccode u_seccode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .code_valid_i (code_valid_i),
      .code_ready_o (code_ready_o),
      .code_i       (code_i),
      .code_rvalid_o(code_rvalid_o),
      .code_rdata_o (code_rdata_o),
      .chip_req_i   (chip_req),
      .chip_addr_i  (chip_addr),
      .match_req_i  (match_req),
      .match_addr_i (match_addr),
      .match_gnt_o  (match_gnt),
      .rdata_o      (code_rdata)
  );

  logic unused_record;
  assign unused_record = ^{record_q.channel, mod_busy, work_q.open.hist.spare, update_bit_carry[0]};

  `MRJ_ASSERT_KNOWN(StepKnown, step_q)
  `MRJ_ASSERT_KNOWN(RecordValidKnown, record_valid_i)
  `MRJ_ASSERT_KNOWN(StartValidKnown, chan_start_valid_i)
  `MRJ_ASSERT_KNOWN(IntervalReadyKnown, interval_ready_i)
  `MRJ_ASSERT_KNOWN(StatusReadyKnown, status_ready_i)
  `MRJ_ASSERT(RecordKnown, record_valid_i |-> !$isunknown({record_i.channel, record_i.tag}))
  `MRJ_ASSERT(RecordChannelInRange, record_valid_i |-> 32'(record_i.channel) < NumChannels)
  `MRJ_ASSERT(StartKnown, chan_start_valid_i |-> !$isunknown(chan_start_i))
  `MRJ_ASSERT_STABLE(RecordStable, record_valid_i, record_ready_o, record_i)
  `MRJ_ASSERT_STABLE(StartStable, chan_start_valid_i, chan_start_ready_o, chan_start_i)
  `MRJ_ASSERT_STABLE(IntervalStable, interval_valid_o, interval_ready_i, interval_o)
  `MRJ_ASSERT_STABLE(StatusStable, status_valid_o, status_ready_i, status_o)
  `MRJ_ASSERT(IntervalKnown, interval_valid_o |-> !$isunknown(interval_o))
  `MRJ_ASSERT(DataKnown, data_valid_o |-> !$isunknown(data_o))
  `MRJ_ASSERT(StatusKnown, status_valid_o |-> !$isunknown(status_o))
  `MRJ_ASSERT(
      IntervalEpochs,
      interval_valid_o |-> interval_o.epochs != '0 && 32'(interval_o.epochs) <= MaxCohEpochs)
  `MRJ_ASSERT(QueuedOnce, record_accept |-> !pending_q[record_i.channel])
  `MRJ_ASSERT(PopPending, queue_pop |-> pending_q[queue_channel])
  `MRJ_ASSERT(BinInRange, step_q == S_UPDATE && update_count |-> update_bin < work_q.cfg.bit_len)
  `MRJ_ASSERT(ModIdle, mod_start |-> !mod_busy)
  `MRJ_ASSERT(OutputsDrained, step_q == S_UPDATE |-> !interval_valid_q && !status_valid_q)
  `MRJ_ASSERT(SearchInTime, step_q == S_IDLE && queue_valid |-> !search_wait)
  `MRJ_COVER(RecordOverrun, record_overrun)
  `MRJ_COVER(StaleRecord, step_q == S_CHECK && check_stale)
  `MRJ_COVER(EpochGap, step_q == S_CHECK && work_q.prev_valid && !check_consecutive)
  `MRJ_COVER(BitSyncApplied, step_q == S_UPDATE && bit_sync_event_q)
  `MRJ_COVER(SecSyncApplied, step_q == S_UPDATE && sec_sync_event_q)
  `MRJ_COVER(SecSyncInverted, step_q == S_UPDATE && sec_sync_event_q && work_q.inverted)
  `MRJ_COVER(SecSyncAfterGap, step_q == S_UPDATE && sec_sync_event_q && !consecutive_q)
  `MRJ_COVER(SearchNotFound, step_q == S_CHECK && result_open_q && !result_q.found)
  `MRJ_COVER(WipedNegative, step_q == S_UPDATE && complement_q)
  `MRJ_COVER(DataWord, data_valid_o)
  `MRJ_COVER(StartInFlight, start_take && step_q != S_IDLE && chan_start_i.channel == channel_q)
  `MRJ_COVER(IntervalWait, interval_valid_o && !interval_ready_i)

endmodule
