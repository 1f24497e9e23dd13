// Channel status RAM and channel events of the tracking control unit
//
// The status streams of corr, sync and the loops, the clear of a start and the
// APB reads share one RAM word per channel, and we serve one of them at a
// time. An overrun count is read, incremented and written back, which holds
// the RAM for three cycles. Items of an old run are taken and dropped, and
// after reset every word is written to zero before anything else is served.

`include "mrj_assert.svh"

module mrj_trk_ctrl_status
  import mrj_trk_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic             [NumChannels-1:0][RunTagW-1:0] tags_i,
    input  logic             [NumChannels-1:0]              start_late_i,
    input  logic             [NumChannels-1:0]              stopped_i,
    input  logic                                            clear_valid_i,
    input  logic             [   ChannelW-1:0]              clear_channel_i,
    output logic                                            clear_ready_o,
    input  logic                                            corr_valid_i,
    output logic                                            corr_ready_o,
    input  trk_corr_status_t                                corr_i,
    input  logic                                            sync_valid_i,
    output logic                                            sync_ready_o,
    input  trk_sync_status_t                                sync_i,
    input  logic                                            loop_valid_i,
    output logic                                            loop_ready_o,
    input  trk_loop_status_t                                loop_i,
    input  logic                                            events_write_i,
    input  logic             [   ChannelW-1:0]              events_channel_i,
    input  trk_events_t                                     events_clear_i,
    input  logic                                            read_req_i,
    input  logic             [   ChannelW-1:0]              read_channel_i,
    output logic                                            read_done_o,
    output trk_ctrl_status_t                                read_data_o,
    output trk_events_t      [NumChannels-1:0]              events_o,
    output logic                                            record_overrun_o,
    output logic                                            loop_overrun_o
);

  localparam int unsigned RamW = 64;
  localparam int unsigned StatusW = $bits(trk_ctrl_status_t);

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_CAPTURE,
    OP_WRITE,
    OP_ANSWER
  } op_state_e;

  // Requests, one taken a cycle
  logic corr_ok;
  logic sync_ok;
  logic loop_ok;
  logic pick_clear;
  logic pick_corr;
  logic pick_sync;
  logic pick_loop;
  logic pick_read;
  op_state_e state_q;
  logic idle;
  logic sweep_q;
  logic [ChannelW-1:0] sweep_channel_q;

  assign idle = state_q == OP_IDLE && !sweep_q;
  assign corr_ok = corr_i.tag == tags_i[corr_i.channel];
  assign sync_ok = sync_i.tag == tags_i[sync_i.channel];
  assign loop_ok = loop_i.tag == tags_i[loop_i.channel];

  // An APB read goes first to keep the access bound. The bus leaves at least
  // two idle cycles between its reads, so the streams are never starved.
  assign pick_clear = idle && clear_valid_i;
  assign pick_read = idle && !clear_valid_i && read_req_i;
  assign pick_corr = idle && !clear_valid_i && !read_req_i && corr_valid_i;
  assign pick_sync = idle && !clear_valid_i && !read_req_i && !corr_valid_i && sync_valid_i;
  assign pick_loop = idle && !clear_valid_i && !read_req_i && !corr_valid_i && !sync_valid_i
      && loop_valid_i;

  assign clear_ready_o = pick_clear;
  assign corr_ready_o = pick_corr;
  assign sync_ready_o = pick_sync;
  assign loop_ready_o = pick_loop;

  // Operation in flight
  logic [ChannelW-1:0] channel_q;
  logic record_inc_q;
  logic loop_inc_q;
  logic [2:0] sync_bits_q;
  logic sync_merge_q;
  trk_ctrl_status_t word_q;
  trk_ctrl_status_t updated;
  logic rmw;
  logic ram_req;
  logic ram_we;
  logic [ChannelW-1:0] ram_addr;
  logic [RamW-1:0] ram_wdata;
  logic [RamW-1:0] ram_mask;
  logic [RamW-1:0] ram_rdata;

  assign rmw = (pick_corr && corr_ok) || (pick_sync && sync_ok && sync_i.ev_record_overrun);

  // Status words are cleared by reset, unlike the other RAMs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q         <= 1'b1;
      sweep_channel_q <= '0;
    end else if (sweep_q) begin
      sweep_channel_q <= sweep_channel_q + 1'b1;
      if (sweep_channel_q == ChannelW'(NumChannels - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OP_IDLE;
    end else begin
      unique case (state_q)
        OP_IDLE: begin
          if (rmw || pick_read) begin
            state_q <= OP_CAPTURE;
          end
        end
        OP_CAPTURE: state_q <= read_req_i && !record_inc_q && !loop_inc_q ? OP_ANSWER : OP_WRITE;
        default: state_q <= OP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == OP_IDLE) begin
      record_inc_q <= 1'b0;
      loop_inc_q   <= 1'b0;
      sync_merge_q <= 1'b0;
      if (pick_corr) begin
        channel_q  <= corr_i.channel;
        loop_inc_q <= 1'b1;
      end else if (pick_sync) begin
        channel_q    <= sync_i.channel;
        record_inc_q <= 1'b1;
        sync_merge_q <= 1'b1;
        sync_bits_q  <= {sync_i.bit_sync, sync_i.sec_sync, sync_i.inverted};
      end else begin
        channel_q <= read_channel_i;
      end
    end
    if (state_q == OP_CAPTURE) begin
      word_q <= ram_rdata[StatusW-1:0];
    end
  end

  // Saturating counters and the sync fields of a read-modify-write
  always_comb begin
    updated = word_q;
    if (record_inc_q && word_q.record_overruns != '1) begin
      updated.record_overruns = word_q.record_overruns + 1'b1;
    end
    if (loop_inc_q && word_q.loop_overruns != '1) begin
      updated.loop_overruns = word_q.loop_overruns + 1'b1;
    end
    if (sync_merge_q) begin
      {updated.bit_sync, updated.sec_sync, updated.inverted} = sync_bits_q;
    end
  end

  // RAM port
  trk_ctrl_status_t fields;
  trk_ctrl_status_t field_mask;

  always_comb begin
    fields     = '0;
    field_mask = '0;
    ram_req    = 1'b0;
    ram_we     = 1'b0;
    ram_addr   = channel_q;

    if (sweep_q) begin
      ram_req    = 1'b1;
      ram_we     = 1'b1;
      ram_addr   = sweep_channel_q;
      field_mask = '1;
    end else if (pick_clear) begin
      ram_req    = 1'b1;
      ram_we     = 1'b1;
      ram_addr   = clear_channel_i;
      field_mask = '1;
    end else if (rmw || pick_read) begin
      ram_req  = 1'b1;
      ram_addr = pick_corr ? corr_i.channel : pick_sync ? sync_i.channel : read_channel_i;
    end else if (pick_sync && sync_ok) begin
      ram_req             = 1'b1;
      ram_we              = 1'b1;
      ram_addr            = sync_i.channel;
      fields.bit_sync     = sync_i.bit_sync;
      fields.sec_sync     = sync_i.sec_sync;
      fields.inverted     = sync_i.inverted;
      field_mask.bit_sync = 1'b1;
      field_mask.sec_sync = 1'b1;
      field_mask.inverted = 1'b1;
    end else if (pick_loop && loop_ok) begin
      ram_req              = 1'b1;
      ram_we               = 1'b1;
      ram_addr             = loop_i.channel;
      fields.mode          = loop_i.mode;
      fields.pl            = loop_i.pl;
      fields.cn0_valid     = loop_i.cn0_valid;
      fields.cn0           = loop_i.cn0;
      field_mask.mode      = LOOP_TRACK;
      field_mask.pl        = '1;
      field_mask.cn0_valid = 1'b1;
      field_mask.cn0       = '1;
    end else if (state_q == OP_WRITE) begin
      ram_req    = 1'b1;
      ram_we     = 1'b1;
      fields     = updated;
      field_mask = '1;
    end
  end

  assign ram_wdata = RamW'(fields);
  assign ram_mask  = RamW'(field_mask);

  mrj_ram_sp_mask #(
      .Words(NumChannels),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .bmask_i(ram_mask),
      .rdata_o(ram_rdata)
  );

  assign read_done_o = state_q == OP_ANSWER;
  assign read_data_o = word_q;

  // Events, in flops because CH_EVENTS answers without wait states
  trk_events_t [NumChannels-1:0] events_q;
  trk_events_t [NumChannels-1:0] events_d;

  always_comb begin
    events_d = events_q;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (events_write_i && events_channel_i == ChannelW'(channel)) begin
        events_d[channel] = events_d[channel] & ~events_clear_i;
      end
      if (pick_clear && clear_channel_i == ChannelW'(channel)) begin
        events_d[channel] = '0;
      end
      events_d[channel][EV_START_LATE] = events_d[channel][EV_START_LATE] || start_late_i[channel];
      events_d[channel][EV_STOPPED]    = events_d[channel][EV_STOPPED] || stopped_i[channel];
    end

    if (pick_corr && corr_ok) begin
      events_d[corr_i.channel][EV_LOOP_OVERRUN] = 1'b1;
    end
    if (pick_sync && sync_ok) begin
      events_d[sync_i.channel][EV_BIT_SYNC] = events_d[sync_i.channel][EV_BIT_SYNC]
          || sync_i.ev_bit_sync;
      events_d[sync_i.channel][EV_SEC_SYNC] = events_d[sync_i.channel][EV_SEC_SYNC]
          || sync_i.ev_sec_sync;
      events_d[sync_i.channel][EV_RECORD_OVERRUN] =
          events_d[sync_i.channel][EV_RECORD_OVERRUN] || sync_i.ev_record_overrun;
    end
    if (pick_loop && loop_ok) begin
      events_d[loop_i.channel][EV_PHASE_LOCK] = events_d[loop_i.channel][EV_PHASE_LOCK]
          || loop_i.ev_phase_lock;
      events_d[loop_i.channel][EV_LOSS_OF_LOCK] = events_d[loop_i.channel][EV_LOSS_OF_LOCK]
          || loop_i.ev_loss_of_lock;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;
  assign record_overrun_o = pick_sync && sync_ok && sync_i.ev_record_overrun;
  assign loop_overrun_o = pick_corr && corr_ok;

  logic [RamW-StatusW-1:0] unused_rdata;
  assign unused_rdata = ram_rdata[RamW-1:StatusW];

  // Assertions
  `MRJ_ASSERT_KNOWN(CorrValidKnown, corr_valid_i)
  `MRJ_ASSERT_KNOWN(SyncValidKnown, sync_valid_i)
  `MRJ_ASSERT_KNOWN(LoopValidKnown, loop_valid_i)
  `MRJ_ASSERT_KNOWN(ClearValidKnown, clear_valid_i)
  `MRJ_ASSERT_STABLE(CorrStable, corr_valid_i, corr_ready_o, corr_i)
  `MRJ_ASSERT_STABLE(SyncStable, sync_valid_i, sync_ready_o, sync_i)
  `MRJ_ASSERT_STABLE(LoopStable, loop_valid_i, loop_ready_o, loop_i)
  `MRJ_ASSERT_STABLE(ClearStable, clear_valid_i, clear_ready_o, clear_channel_i)
  `MRJ_ASSERT(CorrChannelInRange, corr_valid_i |-> 32'(corr_i.channel) < NumChannels)
  `MRJ_ASSERT(SyncChannelInRange, sync_valid_i |-> 32'(sync_i.channel) < NumChannels)
  `MRJ_ASSERT(LoopChannelInRange, loop_valid_i |-> 32'(loop_i.channel) < NumChannels)
  `MRJ_ASSERT(OneOperation, $onehot0({pick_clear, pick_corr, pick_sync, pick_loop, pick_read}))
  `MRJ_ASSERT(SweepOnlyIdle, sweep_q |-> state_q == OP_IDLE)
  `MRJ_COVER(StaleItemDropped,
             (pick_corr && !corr_ok) || (pick_sync && !sync_ok) || (pick_loop && !loop_ok))
  `MRJ_COVER(RecordOverrunCounted, record_overrun_o)
  `MRJ_COVER(ReadWaits, read_req_i && state_q != OP_IDLE)

endmodule
