// Code generator of the tracking engine
//
// Every channel keeps its LFSR code settings and its code state between visits
// in one code state RAM. A start writes the settings and queues the channel's
// seek, and the seeks run one at a time and write the state of the first visit.
// For a visit we read the state at seq's fetch, prime the window advance with
// it, and write the advanced state back at seq's write-back strobe.

`include "mrj_assert.svh"

module mrj_trk_codegen
  import mrj_trk_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic              [  NumChannels-1:0][RunTagW-1:0] tags_i,
    input  logic                                               chan_start_valid_i,
    output logic                                               chan_start_ready_o,
    input  trk_chan_start_t                                    chan_start_i,
    output logic                                               seek_done_valid_o,
    output trk_seek_done_t                                     seek_done_o,
    output logic                                               seek_busy_o,
    input  logic                                               visit_valid_i,
    output logic                                               visit_ready_o,
    input  trk_visit_t                                         visit_i,
    input  trk_state_access_t                                  access_i,
    input  logic                                               start_i,
    input  logic                                               step_valid_i,
    input  logic              [    ChipStepW-1:0]              step_i,
    input  logic                                               end_i,
    output trk_chip_window_t                                   window_o,
    input  logic                                               code_valid_i,
    output logic                                               code_ready_o,
    input  trk_code_access_t                                   code_i,
    output logic                                               code_rvalid_o,
    output logic              [     ApbDataW-1:0]              code_rdata_o,
    input  logic                                               table_build_valid_i,
    output logic                                               table_build_ready_o,
    input  trk_table_build_t                                   table_build_i,
    output trk_table_status_t [ResidueTables-1:0]              table_status_o
);

  localparam int unsigned EntryW = $bits(trk_lfsr_entry_t);
  localparam int unsigned SliceW = 64;
  localparam int unsigned Slices = (EntryW + SliceW - 1) / SliceW;
  localparam int unsigned RamW = Slices * SliceW;
  localparam int unsigned VisitsInFlight = 2;
  localparam int unsigned VisitCountW = $clog2(VisitsInFlight + 1);

  typedef enum logic [2:0] {
    SEEK_IDLE,
    SEEK_POP,
    SEEK_READ,
    SEEK_REQUEST,
    SEEK_RUN,
    SEEK_WRITE,
    SEEK_REPORT
  } seek_state_e;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Code state RAM
  logic ram_req;
  logic ram_we;
  logic [ChannelW-1:0] ram_addr;
  trk_lfsr_entry_t ram_wdata, ram_mask, ram_rdata;
  logic [RamW-1:0] ram_wide_wdata, ram_wide_mask, ram_wide_rdata;

  assign ram_wide_wdata = RamW'(ram_wdata);
  assign ram_wide_mask  = RamW'(ram_mask);
  assign ram_rdata      = trk_lfsr_entry_t'(ram_wide_rdata[EntryW-1:0]);

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    mrj_ram_sp_mask #(
        .Words(NumChannels),
        .Width(SliceW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wide_wdata[slice*SliceW+:SliceW]),
        .bmask_i(ram_wide_mask[slice*SliceW+:SliceW]),
        .rdata_o(ram_wide_rdata[slice*SliceW+:SliceW])
    );
  end

  // Tag of each channel's latest start, ahead of tags_i until seq sees the start
  logic [NumChannels-1:0][RunTagW-1:0] start_tag_q;
  logic [NumChannels-1:0] queued_q;

  // Seek sequence
  seek_state_e seek_state_q, seek_state_d;
  logic [ChannelW-1:0] seek_channel_q;
  logic [RunTagW-1:0] seek_tag_q;
  logic seek_req_valid;
  logic seek_req_ready;
  trk_seek_req_t seek_req;
  logic seek_result_valid;
  logic seek_result_ready;
  trk_seek_result_t seek_result;

  // Who uses the RAM this cycle. The two visit strobes come first and never
  // wait, then the seek's write, the start and the seek's read.
  logic visit_access;
  logic writeback_keep;
  logic seek_write;
  logic start_take;
  logic seek_read;

  assign visit_access       = access_i.fetch || access_i.write;
  assign seek_write         = seek_state_q == SEEK_WRITE && !visit_access;
  assign chan_start_ready_o = run_q && !visit_access && seek_state_q != SEEK_WRITE;
  assign start_take         = chan_start_valid_i && chan_start_ready_o;
  assign seek_read          = seek_state_q == SEEK_READ && !visit_access && !start_take;

  trk_lfsr_state_t writeback_state;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    ram_mask  = '0;
    if (access_i.fetch) begin
      ram_req  = 1'b1;
      ram_addr = access_i.fetch_channel;
    end else if (access_i.write) begin
      ram_req         = 1'b1;
      ram_we          = 1'b1;
      ram_addr        = access_i.write_channel;
      ram_wdata.state = writeback_state;
      ram_mask.state  = {$bits(trk_lfsr_state_t) {writeback_keep}};
    end else if (seek_write) begin
      ram_req         = 1'b1;
      ram_we          = 1'b1;
      ram_addr        = seek_channel_q;
      ram_wdata.state = seek_result.state;
      ram_mask.state  = '1;
    end else if (start_take) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = chan_start_i.channel;
      ram_wdata = '{
          start_chip: chan_start_i.cfg.start_chip,
          code: '{
              code_len: chan_start_i.cfg.code_len,
              a: chan_start_i.cfg.lfsr_a,
              b: chan_start_i.cfg.lfsr_b
          },
          state: '0
      };
      ram_mask = '{start_chip: '1, code: '1, state: '0};
    end else if (seek_read) begin
      ram_req  = 1'b1;
      ram_addr = seek_channel_q;
    end
  end

  // Starts
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [ChannelW-1:0] queue_head;

  // A restart of a channel that still waits in the queue keeps its place,
  // because the seek reads the settings and the tag only when it begins
  assign queue_push = start_take && !queued_q[chan_start_i.channel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_tag_q <= '0;
      queued_q    <= '0;
    end else begin
      if (seek_read) begin
        queued_q[seek_channel_q] <= 1'b0;
      end
      if (start_take) begin
        start_tag_q[chan_start_i.channel] <= chan_start_i.tag;
        queued_q[chan_start_i.channel]    <= 1'b1;
      end
    end
  end

  mrj_trk_codegen_order u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (queue_push),
      .push_channel_i(chan_start_i.channel),
      .pop_i         (queue_pop),
      .head_o        (queue_head),
      .empty_o       (queue_empty),
      .full_o        (queue_full)
  );

  // Seeks
  logic seek_current;
  logic seek_seen;
  logic done_valid_q;

  assign queue_pop = seek_state_q == SEEK_IDLE && !queue_empty && !start_take;
  assign seek_req_valid = seek_state_q == SEEK_REQUEST;
  assign seek_current = seek_tag_q == start_tag_q[seek_channel_q];
  assign seek_seen = seek_tag_q == tags_i[seek_channel_q];

  assign seek_req = '{
          channel: seek_channel_q,
          tag: seek_tag_q,
          code: ram_rdata.code,
          start_chip: ram_rdata.start_chip
      };

  always_comb begin
    seek_state_d      = seek_state_q;
    seek_result_ready = 1'b0;
    unique case (seek_state_q)
      SEEK_IDLE: begin
        if (queue_pop) begin
          seek_state_d = SEEK_POP;
        end
      end
      SEEK_POP:     seek_state_d = SEEK_READ;
      SEEK_READ: begin
        if (seek_read) begin
          seek_state_d = SEEK_REQUEST;
        end
      end
      SEEK_REQUEST: seek_state_d = SEEK_RUN;
      SEEK_RUN: begin
        if (seek_result_valid) begin
          if (seek_current) begin
            seek_state_d = SEEK_WRITE;
          end else begin
            seek_result_ready = 1'b1;
            seek_state_d      = SEEK_IDLE;
          end
        end
      end
      SEEK_WRITE: begin
        if (seek_write) begin
          seek_result_ready = 1'b1;
          seek_state_d      = SEEK_REPORT;
        end
      end
      SEEK_REPORT: begin
        if (!seek_current || seek_seen) begin
          seek_state_d = SEEK_IDLE;
        end
      end
      default:      seek_state_d = SEEK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seek_state_q <= SEEK_IDLE;
      done_valid_q <= 1'b0;
    end else begin
      seek_state_q <= seek_state_d;
      done_valid_q <= seek_state_q == SEEK_REPORT && seek_current && seek_seen;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seek_state_q == SEEK_POP) begin
      seek_channel_q <= queue_head;
    end
    if (seek_read) begin
      seek_tag_q <= start_tag_q[seek_channel_q];
    end
  end

  mrj_trk_codegen_seek u_seek (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (seek_req_valid),
      .req_ready_o   (seek_req_ready),
      .req_i         (seek_req),
      .abort_i       (1'b0),
      .result_valid_o(seek_result_valid),
      .result_ready_i(seek_result_ready),
      .result_o      (seek_result)
  );

  // Seq only counts a seek done once its tag has reached tags_i, so the
  // report waits for that and is dropped if the channel restarted meanwhile
  assign seek_done_valid_o = done_valid_q;
  assign seek_done_o       = '{channel: seek_channel_q, tag: seek_tag_q};
  assign seek_busy_o       = !queue_empty || seek_state_q != SEEK_IDLE;

  // Visits in flight, from the fetch to the write-back
  logic [VisitsInFlight-1:0][ChannelW-1:0] visit_channel_q;
  logic [VisitsInFlight-1:0][RunTagW-1:0] visit_tag_q;
  logic [VisitCountW-1:0] visit_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_count_q <= '0;
    end else if (access_i.fetch) begin
      visit_count_q <= visit_count_q + 1'b1;
    end else if (access_i.write) begin
      visit_count_q <= visit_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_i.fetch) begin
      visit_channel_q[visit_count_q[0]] <= visit_i.channel;
      visit_tag_q[visit_count_q[0]]     <= visit_i.tag;
    end else if (access_i.write) begin
      visit_channel_q[0] <= visit_channel_q[1];
      visit_tag_q[0]     <= visit_tag_q[1];
    end
  end

  assign visit_ready_o = run_q;

  // A write-back of a run that has been restarted would overwrite the seek
  // of the new run, so it is dropped
  assign writeback_keep = visit_tag_q[0] == start_tag_q[access_i.write_channel]
      && visit_tag_q[0] == tags_i[access_i.write_channel];

  // Fetched entry. A start visit's first word can enter the lanes after the
  // next visit's fetch, so we hold the fetched entry here until the advance
  // has handed its primed state to the visit before.
  logic fetch_q;
  logic fetched_q;
  logic load;
  logic primed_q;
  trk_lfsr_state_t fetched_state_q;
  trk_lfsr_code_t fetched_code_q;

  assign load = fetched_q && !primed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q   <= 1'b0;
      fetched_q <= 1'b0;
      primed_q  <= 1'b0;
    end else begin
      fetch_q <= access_i.fetch;
      if (fetch_q) begin
        fetched_q <= 1'b1;
      end else if (load) begin
        fetched_q <= 1'b0;
      end
      if (start_i) begin
        primed_q <= 1'b0;
      end else if (load) begin
        primed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      fetched_state_q <= ram_rdata.state;
      fetched_code_q  <= ram_rdata.code;
    end
  end

  // Window advance
  logic writeback_valid;
  logic writeback_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_ready_q <= 1'b0;
    end else if (writeback_valid) begin
      writeback_ready_q <= 1'b1;
    end else if (access_i.write) begin
      writeback_ready_q <= 1'b0;
    end
  end

  mrj_trk_codegen_advance u_advance (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load),
      .load_state_i (fetched_state_q),
      .load_code_i  (fetched_code_q),
      .start_i      (start_i),
      .step_valid_i (step_valid_i),
      .step_i       (step_i),
      .end_i        (end_i),
      .window_o     (window_o),
      .state_valid_o(writeback_valid),
      .state_o      (writeback_state)
  );

  // Memory codes and residue reads
  mrj_trk_codegen_memory u_memory (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .code_valid_i (code_valid_i),
      .code_ready_o (code_ready_o),
      .code_i       (code_i),
      .code_rvalid_o(code_rvalid_o),
      .code_rdata_o (code_rdata_o)
  );

  // Table builds are taken and have no effect yet, so both tables stay invalid
  assign table_build_ready_o = run_q;
  assign table_status_o      = '0;

  // Fields that other units use
  logic unused_build;
  logic unused_start;
  logic unused_visit;
  logic [RamW-EntryW-1:0] unused_pad;

  assign unused_build = ^table_build_i;
  assign unused_start = ^chan_start_i.cfg;
  assign unused_visit = ^{visit_i.first, visit_i.first_sample, visit_i.tic, visit_i.last};
  assign unused_pad   = ram_wide_rdata[RamW-1:EntryW];

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, {chan_start_valid_i, visit_valid_i, start_i, end_i,
                                 table_build_valid_i})
  `MRJ_ASSERT_KNOWN(AccessKnown, {access_i.fetch, access_i.write})
  `MRJ_ASSERT_KNOWN(ReadyKnown, {chan_start_ready_o, visit_ready_o})
  `MRJ_ASSERT_KNOWN(SeekKnown, {seek_done_valid_o, seek_busy_o})
  `MRJ_ASSERT_KNOWN(StartKnown, chan_start_valid_i ? chan_start_i : '0)
  `MRJ_ASSERT_KNOWN(SeekDoneKnown, seek_done_valid_o ? seek_done_o : '0)
  `MRJ_ASSERT_STABLE(StartStable, chan_start_valid_i, chan_start_ready_o, chan_start_i)
  `MRJ_ASSERT(StartInCode,
              chan_start_valid_i |-> chan_start_i.cfg.start_chip < chan_start_i.cfg.code_len)
  `MRJ_ASSERT(VisitWithFetch, visit_valid_i == access_i.fetch)
  `MRJ_ASSERT(VisitChannel, visit_valid_i |-> visit_i.channel == access_i.fetch_channel)
  `MRJ_ASSERT(FetchNotWithWrite, !(access_i.fetch && access_i.write))
  `MRJ_ASSERT(VisitsBounded, access_i.fetch |-> visit_count_q < VisitCountW'(VisitsInFlight))
  `MRJ_ASSERT(
      WriteBackOfVisit,
      access_i.write |-> visit_count_q != '0 && visit_channel_q[0] == access_i.write_channel)
  `MRJ_ASSERT(WriteBackAfterEnd, access_i.write |-> writeback_ready_q)
  `MRJ_ASSERT(WriteBackNotLost, writeback_valid |-> !writeback_ready_q)
  `MRJ_ASSERT(FetchedFree, fetch_q |-> !fetched_q || load)
  `MRJ_ASSERT(StartPrimed, start_i |-> primed_q || load)
  `MRJ_ASSERT(QueueRoom, queue_push |-> !queue_full)
  `MRJ_ASSERT(SeekTaken, seek_req_valid |-> seek_req_ready)
  `MRJ_ASSERT(ResultInRun, seek_result_valid |-> seek_state_q inside {SEEK_RUN, SEEK_WRITE})
  `MRJ_ASSERT(
      ResultOfSeek,
      seek_result_valid |-> seek_result.channel == seek_channel_q && seek_result.tag == seek_tag_q)
  `MRJ_COVER(RestartWhileQueued, start_take && queued_q[chan_start_i.channel])
  `MRJ_COVER(SeekDropped, seek_state_q == SEEK_RUN && seek_result_valid && !seek_current)
  `MRJ_COVER(ReportWaits, seek_state_q == SEEK_REPORT && seek_current && !seek_seen)
  `MRJ_COVER(WriteBackDropped, access_i.write && !writeback_keep)
  `MRJ_COVER(StartHeld, chan_start_valid_i && !chan_start_ready_o)
  `MRJ_COVER(FetchBeforeStart, fetch_q && primed_q)
  `MRJ_COVER(LoadAtStart, load && start_i)

endmodule
