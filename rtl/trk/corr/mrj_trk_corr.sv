// Correlator unit of the tracking engine
//
// We keep every channel's NCO state and settings in one channel RAM, its sums
// in a second and its pending loop update in a third, with the valid bits in
// flops. A fetch reads the state and the pending entry into one of two visit
// slots, the lanes start from that slot at the visit's first word, which also
// reads the sums, and the slot's pending entry follows every loop write until
// the cut applies it. The slot then holds the final state until the write-back.
// Records, loop overruns and the TIC measurements leave through their own
// streams.

`include "mrj_assert.svh"

module mrj_trk_corr
  import mrj_trk_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  trk_rate_e                                        rate_i,
    input  logic              [     StampW-1:0]              cycle_i,
    input  logic              [NumChannels-1:0][RunTagW-1:0] tags_i,
    input  logic                                             chan_start_valid_i,
    output logic                                             chan_start_ready_o,
    input  trk_chan_start_t                                  chan_start_i,
    input  logic                                             visit_valid_i,
    output logic                                             visit_ready_o,
    input  trk_visit_t                                       visit_i,
    input  trk_state_access_t                                access_i,
    input  logic                                             word_valid_i,
    input  trk_lane_word_t                                   word_i,
    output logic                                             cut_o,
    output logic                                             code_start_o,
    output logic                                             code_end_o,
    output logic                                             step_valid_o,
    output logic              [  ChipStepW-1:0]              step_o,
    input  trk_chip_window_t                                 window_i,
    input  logic                                             update_valid_i,
    output logic                                             update_ready_o,
    input  trk_update_t                                      update_i,
    output logic                                             record_valid_o,
    input  logic                                             record_ready_i,
    output trk_record_t                                      record_o,
    output logic                                             status_valid_o,
    input  logic                                             status_ready_i,
    output trk_corr_status_t                                 status_o,
    output logic                                             meas_valid_o,
    output logic              [   ChannelW-1:0]              meas_channel_o,
    output trk_meas_t                                        meas_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned StatusDepth = 4;
  localparam int unsigned StatusCountW = $clog2(StatusDepth + 1);
  localparam int unsigned PhaseW = CodeChipW + CodeFracW + 1;
  localparam int unsigned QuadW = 8;
  localparam logic signed [PhaseW-1:0] HalfChip = PhaseW'(1) << (CodeFracW - 1);

  typedef struct packed {
    trk_nco_state_t     state;
    logic [ChipW-1:0]   code_len;
    logic               boc;
    logic [OffsetW-1:0] offset_near;
    logic [OffsetW-1:0] offset_far;
    trk_loop_state_e    loop_state;
    logic [Cn0W-1:0]    cn0;
  } chan_entry_t;

  typedef struct packed {
    logic [EpochW-1:0]    target_epoch;
    logic [CarrW-1:0]     carr_word;
    logic [CodeWordW-1:0] code_word;
    trk_step_e            step;
    trk_loop_state_e      loop_state;
    logic [Cn0W-1:0]      cn0;
  } pend_entry_t;

  // Pending entry of a slot. A visit cuts at most once, from the fetched epoch
  // to the next, so the target epoch is checked when the entry arrives.
  typedef struct packed {
    logic                 overrun;
    logic [CarrW-1:0]     carr_word;
    logic [CodeWordW-1:0] code_word;
    trk_step_e            step;
    trk_loop_state_e      loop_state;
    logic [Cn0W-1:0]      cn0;
  } slot_pend_t;

  typedef struct packed {
    logic [ChannelW-1:0]   channel;
    logic [RunTagW-1:0]    tag;
    logic                  first;
    logic                  measure;
    logic [LaneCountW-1:0] lanes;
    logic [LaneW-1:0]      skip;
    chan_entry_t           entry;
    slot_pend_t            pend;
  } slot_t;

  // Pending entry as the lanes saw it in the cycle before
  typedef struct packed {
    logic                slot;
    logic [ChannelW-1:0] channel;
    logic                valid;
    logic                overrun;
    trk_step_e           step;
    trk_loop_state_e     loop_state;
    logic [Cn0W-1:0]     cn0;
  } seen_t;

  typedef struct packed {
    logic                valid;
    logic [ChannelW-1:0] channel;
    logic                replaced;
  } write_t;

  // Ports stay closed in reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Run tags as the starts left them
  logic [NumChannels-1:0][RunTagW-1:0] run_tag_q;
  logic start_take;

  assign chan_start_ready_o = alive_q && !access_i.fetch && !access_i.write;
  assign start_take = chan_start_valid_i && chan_start_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_tag_q <= '0;
    end else if (start_take) begin
      run_tag_q[chan_start_i.channel] <= chan_start_i.tag;
    end
  end

  // Loop writes
  logic update_take;
  logic update_write;
  pend_entry_t update_entry;

  assign update_ready_o = alive_q && !access_i.fetch;
  assign update_take = update_valid_i && update_ready_o;
  assign update_write = update_take && update_i.tag == tags_i[update_i.channel]
      && update_i.tag == run_tag_q[update_i.channel];

  assign update_entry = '{
          target_epoch: update_i.target_epoch,
          carr_word: update_i.carr_word,
          code_word: update_i.code_word,
          step: update_i.step,
          loop_state: update_i.loop_state,
          cn0: update_i.cn0
      };

  // Start state
  chan_entry_t start_entry;

  always_comb begin
    start_entry = '{
        state: '{
            extra_history: 1'b1,
            carr_cycles: '0,
            carr_phase: '0,
            carr_word: chan_start_i.cfg.carr_word,
            code_chip: CodeChipW'(chan_start_i.cfg.start_chip),
            code_frac: chan_start_i.cfg.start_frac,
            code_word: chan_start_i.cfg.code_word,
            epoch: '0
        },
        code_len: chan_start_i.cfg.code_len,
        boc: chan_start_i.cfg.boc,
        offset_near: chan_start_i.cfg.offset_near,
        offset_far: chan_start_i.cfg.offset_far,
        loop_state: LOOP_PULL_IN,
        cn0: '0
    };
  end

  // Write-back hold in the slot of the visit that ended
  logic back_slot_q;
  logic [ChannelW-1:0] back_channel;
  logic [RunTagW-1:0] back_tag;
  chan_entry_t back_entry;
  logic back_state_q, back_sums_q;
  logic back_write;
  slot_t [Slots-1:0] slot_q, slot_d;

  assign back_channel = slot_q[back_slot_q].channel;
  assign back_tag = slot_q[back_slot_q].tag;
  assign back_entry = slot_q[back_slot_q].entry;
  assign back_write = access_i.write && back_tag == run_tag_q[access_i.write_channel];

  // Channel RAM
  logic entry_req;
  logic entry_we;
  logic [ChannelW-1:0] entry_addr;
  chan_entry_t entry_wdata;
  chan_entry_t entry_rdata;

  assign entry_req = access_i.fetch || back_write || start_take;
  assign entry_we = !access_i.fetch;
  assign entry_addr = access_i.fetch ? access_i.fetch_channel
                    : access_i.write ? access_i.write_channel
                    : chan_start_i.channel;
  assign entry_wdata = access_i.write ? back_entry : start_entry;

  mrj_trk_ram_wide #(
      .Words(NumChannels),
      .Width($bits(chan_entry_t))
  ) u_entry_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (entry_req),
      .we_i   (entry_we),
      .addr_i (entry_addr),
      .wdata_i(entry_wdata),
      .rdata_o(entry_rdata)
  );

  // Pending RAM
  logic pend_req;
  logic [ChannelW-1:0] pend_addr;
  pend_entry_t pend_rdata;

  assign pend_req  = access_i.fetch || update_write;
  assign pend_addr = access_i.fetch ? access_i.fetch_channel : update_i.channel;

  mrj_trk_ram_wide #(
      .Words(NumChannels),
      .Width($bits(pend_entry_t))
  ) u_pend_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pend_req),
      .we_i   (!access_i.fetch),
      .addr_i (pend_addr),
      .wdata_i(update_entry),
      .rdata_o(pend_rdata)
  );

  // Visit command
  logic [LaneCountW-1:0] visit_lanes;
  logic [LaneW-1:0] visit_skip;
  logic [QuadW-1:0] visit_quad;
  logic [4:0] visit_fifth;

  assign visit_ready_o = alive_q;

  always_comb begin
    unique case (rate_i)
      RATE_20M46: visit_lanes = LaneCountW'((NumLanes < 20) ? NumLanes : 20);
      RATE_4M092: visit_lanes = LaneCountW'((NumLanes < 4) ? NumLanes : 4);
      default:    visit_lanes = LaneCountW'(2);
    endcase
  end

  // Slot pointers
  logic fetch_slot_q;
  logic load_q;
  logic load_slot_q;
  logic lane_slot_q;
  logic active_slot_q;
  logic first_word;
  logic clock_slot;
  logic [1:0] fetched_q;

  assign first_word = word_valid_i && word_i.first;
  assign clock_slot = first_word ? lane_slot_q : active_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_slot_q  <= 1'b0;
      load_q        <= 1'b0;
      load_slot_q   <= 1'b0;
      lane_slot_q   <= 1'b0;
      active_slot_q <= 1'b0;
      fetched_q     <= '0;
    end else begin
      load_q    <= access_i.fetch;
      fetched_q <= fetched_q + 2'(access_i.fetch) - 2'(first_word);
      if (access_i.fetch) begin
        fetch_slot_q <= !fetch_slot_q;
        load_slot_q  <= fetch_slot_q;
      end
      if (first_word) begin
        lane_slot_q   <= !lane_slot_q;
        active_slot_q <= lane_slot_q;
      end
    end
  end

  // Pending valid bits, and what the lanes saw
  logic [NumChannels-1:0] pend_valid_q, pend_valid_d;
  seen_t seen_q, seen_d;
  write_t write_q, write_d;
  trk_lane_update_t lane_update;
  logic lane_cut;
  logic applied;
  logic wrote_seen;
  logic clear;
  logic replaced;
  logic cut_overrun;
  logic replace_overrun;
  trk_nco_state_t lane_state;
  logic state_valid;
  slot_pend_t clock_pend;

  assign clock_pend = slot_q[clock_slot].pend;

  always_comb begin
    seen_d = '{
        slot: clock_slot,
        channel: slot_q[clock_slot].channel,
        valid: pend_valid_q[slot_q[clock_slot].channel],
        overrun: clock_pend.overrun,
        step: clock_pend.step,
        loop_state: clock_pend.loop_state,
        cn0: clock_pend.cn0
    };
    lane_update = '0;
    if (seen_d.valid) begin
      lane_update = '{
          valid: 1'b1,
          carr_word: clock_pend.carr_word,
          code_word: clock_pend.code_word,
          step: clock_pend.step
      };
    end
  end

  // A loop write in the cycle the lanes read the entry wins over the clear
  assign applied = lane_cut && seen_q.valid;
  assign wrote_seen = write_q.valid && write_q.channel == seen_q.channel;
  assign clear = applied && !wrote_seen;
  assign replaced = pend_valid_q[update_i.channel]
      && !(clear && seen_q.channel == update_i.channel);

  assign write_d = '{valid: update_write, channel: update_i.channel, replaced: replaced};

  assign cut_overrun = applied && seen_q.overrun;
  assign replace_overrun = write_q.valid && write_q.replaced && !(applied && wrote_seen);

  always_comb begin
    pend_valid_d = pend_valid_q;
    if (clear) begin
      pend_valid_d[seen_q.channel] = 1'b0;
    end
    if (update_write) begin
      pend_valid_d[update_i.channel] = 1'b1;
    end
    if (start_take) begin
      pend_valid_d[chan_start_i.channel] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      write_q      <= '0;
      seen_q       <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
      write_q      <= write_d;
      seen_q       <= seen_d;
    end
  end

  // A start sample's lane is its position mod P. For P = 20 that is
  // 4 x ((d / 4) mod 5) + d mod 4, and because 16 = 1 mod 5 the first term
  // comes from the sum of the two hex digits of d / 4, at most 30.
  always_comb begin
    visit_quad  = QuadW'(visit_i.first_sample >> 2);
    visit_fifth = 5'(visit_quad[7:4]) + 5'(visit_quad[3:0]);
    if (visit_fifth >= 5'd20) begin
      visit_fifth = visit_fifth - 5'd20;
    end
    if (visit_fifth >= 5'd10) begin
      visit_fifth = visit_fifth - 5'd10;
    end
    if (visit_fifth >= 5'd5) begin
      visit_fifth = visit_fifth - 5'd5;
    end
    unique case (rate_i)
      RATE_20M46: visit_skip = LaneW'({visit_fifth[2:0], visit_i.first_sample[1:0]});
      RATE_4M092: visit_skip = LaneW'(visit_i.first_sample[1:0]);
      default:    visit_skip = LaneW'(visit_i.first_sample[0]);
    endcase
    if (!visit_i.first) begin
      visit_skip = '0;
    end
  end

  // Slots
  function automatic slot_pend_t slot_pend(pend_entry_t pend, logic [EpochW-1:0] epoch);
    slot_pend_t entry;
    entry = '{
        overrun: pend.target_epoch != epoch + 1'b1,
        carr_word: pend.carr_word,
        code_word: pend.code_word,
        step: pend.step,
        loop_state: pend.loop_state,
        cn0: pend.cn0
    };
    return entry;
  endfunction

  always_comb begin
    slot_d = slot_q;

    if (access_i.fetch) begin
      slot_d[fetch_slot_q].channel = visit_i.channel;
      slot_d[fetch_slot_q].tag     = visit_i.tag;
      slot_d[fetch_slot_q].first   = visit_i.first;
      slot_d[fetch_slot_q].measure = visit_i.tic && (!visit_i.first || visit_i.first_sample == '0);
      slot_d[fetch_slot_q].lanes   = visit_lanes;
      slot_d[fetch_slot_q].skip    = visit_skip;
    end

    if (load_q) begin
      slot_d[load_slot_q].entry = entry_rdata;
      slot_d[load_slot_q].pend  = slot_pend(pend_rdata, entry_rdata.state.epoch);
    end

    for (int slot = 0; slot < Slots; slot++) begin
      if (update_write && slot_q[slot].channel == update_i.channel) begin
        slot_d[slot].pend = slot_pend(update_entry, slot_d[slot].entry.state.epoch);
      end
    end

    if (applied) begin
      slot_d[seen_q.slot].entry.loop_state = seen_q.loop_state;
      slot_d[seen_q.slot].entry.cn0        = seen_q.cn0;
    end

    // The fetched state is not read after the visit's first clock, so the
    // final state takes its place until the write-back.
    if (state_valid) begin
      slot_d[active_slot_q].entry.state = lane_state;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  // Sums RAM, read in the cycle after the visit's first word so that the
  // register holds them until the lanes take them, also when the next visit
  // begins in the following cycle. A start visit begins from zero sums and
  // reads nothing, so a start need not clear the RAM, and the read never meets
  // the write of the visit before.
  logic sums_read_q;
  logic sums_zero_q;
  logic sums_fill_q;
  logic sums_clear_q;
  logic sums_valid;
  logic sums_write;
  logic [ChannelW-1:0] sums_addr;
  trk_sums_t sums_rdata;
  trk_sums_t sums_q;
  trk_sums_t lane_sums;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_read_q  <= 1'b0;
      sums_zero_q  <= 1'b0;
      sums_fill_q  <= 1'b0;
      sums_clear_q <= 1'b0;
    end else begin
      sums_read_q  <= first_word && !slot_q[lane_slot_q].first;
      sums_zero_q  <= first_word && slot_q[lane_slot_q].first;
      sums_fill_q  <= sums_read_q || sums_zero_q;
      sums_clear_q <= sums_zero_q;
    end
  end

  assign sums_write = sums_valid && back_tag == run_tag_q[back_channel];
  assign sums_addr  = sums_read_q ? slot_q[active_slot_q].channel : back_channel;

  mrj_trk_ram_wide #(
      .Words(NumChannels),
      .Width($bits(trk_sums_t))
  ) u_sums_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sums_read_q || sums_write),
      .we_i   (!sums_read_q),
      .addr_i (sums_addr),
      .wdata_i(lane_sums),
      .rdata_o(sums_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (sums_fill_q) begin
      sums_q <= sums_clear_q ? '0 : sums_rdata;
    end
  end

  // Lanes
  trk_lane_visit_t lane_visit;
  logic lane_hold;
  logic sums_take;
  logic lane_record_valid;
  trk_record_t lane_record;

  assign lane_visit = '{
          channel: slot_q[lane_slot_q].channel,
          tag: slot_q[lane_slot_q].tag,
          lanes: slot_q[lane_slot_q].lanes,
          skip: slot_q[lane_slot_q].skip,
          code_len: slot_q[lane_slot_q].entry.code_len,
          boc: slot_q[lane_slot_q].entry.boc,
          offset_near: slot_q[lane_slot_q].entry.offset_near,
          offset_far: slot_q[lane_slot_q].entry.offset_far,
          state: slot_q[lane_slot_q].entry.state
      };

  mrj_trk_corr_lanes u_lanes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .word_valid_i  (word_valid_i),
      .word_i        (word_i),
      .visit_i       (lane_visit),
      .update_i      (lane_update),
      .hold_o        (lane_hold),
      .cut_o         (lane_cut),
      .step_valid_o  (step_valid_o),
      .step_o        (step_o),
      .window_i      (window_i),
      .state_valid_o (state_valid),
      .state_o       (lane_state),
      .sums_take_o   (sums_take),
      .sums_i        (sums_q),
      .sums_valid_o  (sums_valid),
      .sums_o        (lane_sums),
      .record_valid_o(lane_record_valid),
      .record_o      (lane_record)
  );

  logic unused_last;
  assign unused_last = visit_i.last;

  assign cut_o = lane_hold;
  assign code_start_o = first_word;
  assign code_end_o = state_valid;

  // Write-back hold, filled at the visit's end and written at the strobe. The
  // sums go straight into their own RAM when they leave the lanes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_slot_q  <= 1'b0;
      back_state_q <= 1'b0;
      back_sums_q  <= 1'b0;
    end else begin
      if (state_valid) begin
        back_slot_q  <= active_slot_q;
        back_state_q <= 1'b1;
        back_sums_q  <= 1'b0;
      end else if (access_i.write) begin
        back_state_q <= 1'b0;
      end
      if (sums_valid) begin
        back_sums_q <= 1'b1;
      end
    end
  end

`ifdef MRJ_ASSERTIONS_ON
  // A fetch into the held slot before its write-back would lose the state, and
  // a cut from an epoch other than the fetched one would miss the overrun check
  logic back_lost_q;
  logic fetched_epoch_q;
  logic [EpochW-1:0] clock_epoch;

  assign clock_epoch = first_word ? slot_q[lane_slot_q].entry.state.epoch : lane_state.epoch;

  always_ff @(posedge clk_i) begin
    fetched_epoch_q <= clock_epoch == slot_q[clock_slot].entry.state.epoch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_lost_q <= 1'b0;
    end else if (state_valid) begin
      back_lost_q <= 1'b0;
    end else if (load_q && load_slot_q == back_slot_q && back_state_q) begin
      back_lost_q <= 1'b1;
    end
  end
`endif

  // Record buffer. The stamp is the cycle in which the record is first
  // offered, which is the cycle sync takes it unless sync holds ready low. We
  // keep it fixed while the record waits, so the payload stays stable.
  logic record_full_q;
  trk_record_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_full_q <= 1'b0;
    end else if (lane_record_valid) begin
      record_full_q <= 1'b1;
    end else if (record_ready_i) begin
      record_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_record_valid) begin
      record_q       <= lane_record;
      record_q.stamp <= cycle_i + 1'b1;
    end
  end

  assign record_valid_o = record_full_q;
  assign record_o = record_q;

  // Loop overruns
  trk_corr_status_t [StatusDepth-1:0] status_q, status_d;
  logic [StatusCountW-1:0] status_count_q, status_count_d;
  logic status_full;

  always_comb begin
    status_d       = status_q;
    status_count_d = status_count_q;
    status_full    = 1'b0;

    if (status_valid_o && status_ready_i) begin
      for (int entry = 0; entry < StatusDepth - 1; entry++) begin
        status_d[entry] = status_q[entry+1];
      end
      status_count_d = status_count_d - 1'b1;
    end

    if (cut_overrun) begin
      if (status_count_d == StatusCountW'(StatusDepth)) begin
        status_full = 1'b1;
      end else begin
        status_d[status_count_d[StatusCountW-2:0]] = '{
            channel: seen_q.channel,
            tag: run_tag_q[seen_q.channel]
        };
        status_count_d = status_count_d + 1'b1;
      end
    end

    if (replace_overrun) begin
      if (status_count_d == StatusCountW'(StatusDepth)) begin
        status_full = 1'b1;
      end else begin
        status_d[status_count_d[StatusCountW-2:0]] = '{
            channel: write_q.channel,
            tag: run_tag_q[write_q.channel]
        };
        status_count_d = status_count_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_count_q <= '0;
    end else begin
      status_count_q <= status_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    status_q <= status_d;
  end

  assign status_valid_o = status_count_q != '0;
  assign status_o = status_q[0];

  // Measurements. A crossing left in the fetched state is a cut at the block's
  // first sample, which takes the update the lanes saw, and a phase below zero
  // after a step back is given in the epoch before.
  logic measure_q;
  logic meas_valid_q;
  logic [ChannelW-1:0] meas_channel_q;
  trk_meas_t meas_q, meas_d;
  logic crossed;
  logic signed [PhaseW-1:0] phase, period, half_step;
  logic signed [PhaseW-1:0] phase_cut;
  logic [ChipW-1:0] chip_step, chip_wrap;
  logic cut_negative;

  assign period = PhaseW'({slot_q[active_slot_q].entry.code_len, {CodeFracW{1'b0}}});
  assign phase = PhaseW'(signed'({
    slot_q[active_slot_q].entry.state.code_chip, slot_q[active_slot_q].entry.state.code_frac
  }));
  assign crossed = phase >= period;

  always_comb begin
    half_step = '0;
    if (seen_q.valid) begin
      unique case (seen_q.step)
        STEP_PLUS_HALF:  half_step = HalfChip;
        STEP_MINUS_HALF: half_step = -HalfChip;
        default:         half_step = '0;
      endcase
    end
  end

  // The three sums are formed side by side to keep them off one path. After a
  // crossing only a step back from the first half of chip C goes below zero,
  // which we decode from the state rather than from the sign of the sum.
  assign phase_cut = phase - period + half_step;
  assign chip_step = ChipW'((phase + half_step) >>> CodeFracW);
  assign chip_wrap = ChipW'((phase + period) >>> CodeFracW);
  assign cut_negative = seen_q.valid && seen_q.step == STEP_MINUS_HALF
      && phase[PhaseW-1:CodeFracW] == period[PhaseW-1:CodeFracW] && !phase[CodeFracW-1];

  always_comb begin
    meas_d = '{
        valid: 1'b1,
        tic_index: '0,
        loop_state: slot_q[active_slot_q].entry.loop_state,
        cn0: slot_q[active_slot_q].entry.cn0,
        epoch: slot_q[active_slot_q].entry.state.epoch,
        chip: phase[CodeFracW+:ChipW],
        frac: phase[CodeFracW-1:0],
        carr_cycles: slot_q[active_slot_q].entry.state.carr_cycles,
        carr_phase: slot_q[active_slot_q].entry.state.carr_phase,
        carr_word: slot_q[active_slot_q].entry.state.carr_word,
        code_word: slot_q[active_slot_q].entry.state.code_word
    };
    if (crossed) begin
      meas_d.epoch = slot_q[active_slot_q].entry.state.epoch + 1'b1;
      meas_d.chip  = phase_cut[CodeFracW+:ChipW];
      meas_d.frac  = phase_cut[CodeFracW-1:0];
      // The cut in the first clock has applied the update, so the NCOs hold
      // its words
      if (seen_q.valid) begin
        meas_d.loop_state = seen_q.loop_state;
        meas_d.cn0        = seen_q.cn0;
        meas_d.carr_word  = lane_state.carr_word;
        meas_d.code_word  = lane_state.code_word;
      end
      if (cut_negative) begin
        meas_d.epoch = slot_q[active_slot_q].entry.state.epoch;
        meas_d.chip  = chip_step;
      end
    end else if (phase < 0) begin
      meas_d.epoch = slot_q[active_slot_q].entry.state.epoch - 1'b1;
      meas_d.chip  = chip_wrap;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measure_q    <= 1'b0;
      meas_valid_q <= 1'b0;
    end else begin
      measure_q    <= first_word && slot_q[lane_slot_q].measure;
      meas_valid_q <= measure_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (measure_q) begin
      meas_q         <= meas_d;
      meas_channel_q <= slot_q[active_slot_q].channel;
    end
  end

  assign meas_valid_o = meas_valid_q;
  assign meas_channel_o = meas_channel_q;
  assign meas_o = meas_q;

  // Assertions
  `MRJ_STATIC_ASSERT(PositionInQuads, BlockPosW <= QuadW + 2)

  `MRJ_ASSERT_KNOWN(StartKnown, {chan_start_valid_i, chan_start_ready_o})
  `MRJ_ASSERT_KNOWN(UpdateKnown, {update_valid_i, update_ready_o})
  `MRJ_ASSERT_KNOWN(AccessKnown, {access_i.fetch, access_i.write})
  `MRJ_ASSERT_KNOWN(OutputValidKnown, {record_valid_o, status_valid_o, meas_valid_o, cut_o})
  `MRJ_ASSERT_KNOWN(RecordKnown, record_valid_o ? record_o : '0)
  `MRJ_ASSERT_KNOWN(StatusKnown, status_valid_o ? status_o : '0)
  `MRJ_ASSERT_KNOWN(MeasKnown, meas_valid_o ? {meas_channel_o, meas_o} : '0)
  `MRJ_ASSERT_STABLE(StartStable, chan_start_valid_i, chan_start_ready_o, chan_start_i)
  `MRJ_ASSERT_STABLE(UpdateStable, update_valid_i, update_ready_o, update_i)
  `MRJ_ASSERT_STABLE(StatusStable, status_valid_o, status_ready_i, status_o)
  `MRJ_ASSERT_STABLE(RecordStable, record_valid_o, record_ready_i, record_o)
  `MRJ_ASSERT(VisitWithFetch, visit_valid_i == access_i.fetch)
  `MRJ_ASSERT(VisitChannel, access_i.fetch |-> visit_i.channel == access_i.fetch_channel)
  `MRJ_ASSERT(RecordBufferFree, lane_record_valid |-> !record_full_q || record_ready_i)
  `MRJ_ASSERT(StatusNoOverflow, !status_full)
  `MRJ_ASSERT(WriteBackFilled, access_i.write |-> back_state_q && back_sums_q)
  `MRJ_ASSERT(WriteBackChannel, access_i.write |-> access_i.write_channel == back_channel)
  `MRJ_ASSERT(WriteBackSlotKept, access_i.write |-> !back_lost_q)
  `MRJ_ASSERT(CutFromFetchedEpoch, lane_cut |-> fetched_epoch_q)
  `MRJ_ASSERT(StartNotWithAccess, start_take |-> !access_i.fetch && !access_i.write)
  `MRJ_ASSERT(ClockSlotLoaded, first_word |-> !(load_q && load_slot_q == lane_slot_q))
  `MRJ_ASSERT(SumsFilled, sums_take |-> $past(sums_fill_q))
  `MRJ_ASSERT(SumsPortFree, !(sums_read_q && sums_valid))
  `MRJ_ASSERT(FirstWordFetched, first_word |-> fetched_q != '0)
  `MRJ_ASSERT(FetchSlotFree, access_i.fetch |-> fetched_q < 2'(Slots))
  `MRJ_ASSERT(CutNegativeDecoded, measure_q && crossed |-> cut_negative == (phase_cut < 0))

  `MRJ_COVER(LoopOverrunAtCut, cut_overrun)
  `MRJ_COVER(LoopOverrunReplace, replace_overrun)
  `MRJ_COVER(WriteWinsOverClear, applied && wrote_seen)
  `MRJ_COVER(MeasAfterCrossing, measure_q && crossed)
  `MRJ_COVER(MeasNegativePhase, measure_q && crossed && cut_negative)
  `MRJ_COVER(RecordWaits, record_valid_o && !record_ready_i)
  `MRJ_COVER(StaleWriteBack, access_i.write && !back_write)

endmodule
