// Code generator of the tracking engine
//
// Every channel keeps its code settings and its code state between visits in
// one code state RAM. A start writes the settings and queues the channel's
// seek, and the seeks run one at a time and write the state of the first visit.
// A seek whose channel seq shows stopped again is dropped at once.
// For a visit we read the state at seq's fetch, prime either the LFSR window
// advance or the two chip streams of a Weil or memory code with it, and write
// the advanced state back at seq's write-back strobe.

`include "mrj_assert.svh"

module mrj_trk_codegen
  import mrj_trk_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic              [  NumChannels-1:0][RunTagW-1:0] tags_i,
    input  trk_chan_state_e   [  NumChannels-1:0]              state_i,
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

  localparam int unsigned EntryW = $bits(trk_code_entry_t);
  localparam int unsigned LfsrW = $bits(trk_lfsr_body_t);
  localparam int unsigned StreamW = $bits(trk_stream_body_t);
  localparam int unsigned StreamStateW = $bits(trk_stream_state_t) * 2;
  localparam int unsigned SliceW = 64;
  localparam int unsigned Slices = (EntryW + SliceW - 1) / SliceW;
  localparam int unsigned RamW = Slices * SliceW;
  localparam int unsigned VisitsInFlight = 2;
  localparam int unsigned VisitCountW = $clog2(VisitsInFlight + 1);

  `MRJ_STATIC_ASSERT(EntryFillsRam, EntryW == RamW)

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
  trk_code_entry_t ram_wdata, ram_mask, ram_rdata;
  logic [RamW-1:0] ram_wide_wdata, ram_wide_mask, ram_wide_rdata;
  trk_lfsr_code_t   ram_lfsr_code;
  trk_stream_code_t ram_stream_code;

  assign ram_wide_wdata  = RamW'(ram_wdata);
  assign ram_wide_mask   = RamW'(ram_mask);
  assign ram_rdata       = trk_code_entry_t'(ram_wide_rdata[EntryW-1:0]);
  assign ram_lfsr_code   = ram_rdata.body[LfsrW-1:$bits(trk_lfsr_state_t)];
  assign ram_stream_code = ram_rdata.body[StreamW-1:StreamStateW];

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
  logic seek_weil_q;
  logic seek_table_q;
  logic [ChipW-1:0] seek_prime_q;
  logic [1:0] direct_req;
  logic [1:0][StreamAddrW-1:0] direct_addr;
  logic [1:0] direct_gnt;
  logic [ResidueWordW-1:0] direct_rdata;

  // Who uses the RAM this cycle. The two visit strobes come first and never
  // wait, then the seek's write, the start and the seek's read.
  logic visit_access;
  logic seek_stopped;
  logic writeback_keep;
  logic seek_write;
  logic start_take;
  logic seek_read;

  assign visit_access       = access_i.fetch || access_i.write;
  assign seek_write         = seek_state_q == SEEK_WRITE && !visit_access && !seek_stopped;
  assign chan_start_ready_o = run_q && !visit_access && seek_state_q != SEEK_WRITE;
  assign start_take         = chan_start_valid_i && chan_start_ready_o;
  assign seek_read          = seek_state_q == SEEK_READ && !visit_access && !start_take;

  trk_lfsr_state_t writeback_state;
  trk_stream_state_t [1:0] writeback_streams_q;
  logic writeback_stream_q;
  logic seek_stream_q;
  trk_stream_state_t [1:0] direct_result;
  logic start_stream;
  trk_lfsr_body_t start_lfsr;
  trk_stream_body_t start_code;

  // The state is the low part of either body, below the settings
  assign start_stream = chan_start_i.cfg.code_src != TRK_CODE_LFSR;
  assign start_lfsr = '{
          code: '{
              code_len: chan_start_i.cfg.code_len,
              a: chan_start_i.cfg.lfsr_a,
              b: chan_start_i.cfg.lfsr_b
          },
          state: '0
      };
  assign start_code = '{
          code: '{
              weil: chan_start_i.cfg.code_src == TRK_CODE_WEIL,
              weil_mode: chan_start_i.cfg.weil_mode,
              weil_table: chan_start_i.cfg.weil_table,
              mem_slot: chan_start_i.cfg.mem_slot,
              code_len: chan_start_i.cfg.code_len,
              weil_index: chan_start_i.cfg.weil_index,
              weil_pos: chan_start_i.cfg.weil_pos
          },
          streams: '0
      };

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
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = access_i.write_channel;
      if (writeback_stream_q) begin
        ram_wdata.body[StreamStateW-1:0] = writeback_streams_q;
        ram_mask.body[StreamStateW-1:0]  = {StreamStateW{writeback_keep}};
      end else begin
        ram_wdata.body[$bits(trk_lfsr_state_t)-1:0] = writeback_state;
        ram_mask.body[$bits(trk_lfsr_state_t)-1:0]  = {$bits(trk_lfsr_state_t) {writeback_keep}};
      end
    end else if (seek_write) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = seek_channel_q;
      if (seek_stream_q) begin
        ram_wdata.body[StreamStateW-1:0] = direct_result;
        ram_mask.body[StreamStateW-1:0]  = '1;
      end else begin
        ram_wdata.body[$bits(trk_lfsr_state_t)-1:0] = seek_result.state;
        ram_mask.body[$bits(trk_lfsr_state_t)-1:0]  = '1;
      end
    end else if (start_take) begin
      ram_req              = 1'b1;
      ram_we               = 1'b1;
      ram_addr             = chan_start_i.channel;
      ram_wdata.stream     = start_stream;
      ram_wdata.start_chip = chan_start_i.cfg.start_chip;
      ram_wdata.body       = start_stream ? CodeBodyW'(start_code) : CodeBodyW'(start_lfsr);
      ram_mask             = '1;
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
  assign seek_req_valid = seek_state_q == SEEK_REQUEST && !ram_rdata.stream && !seek_stopped;
  assign seek_current = seek_tag_q == start_tag_q[seek_channel_q];
  assign seek_seen = seek_tag_q == tags_i[seek_channel_q];

  // Seq has seen the seek's run start and shows the channel stopped again,
  // after a stop, a late start or an overrun. We drop the seek in that cycle,
  // whether it has just left the queue or is under way, because ctrl frees the
  // channel's slot and table in the same cycle. The tag comes with the RAM
  // read, so the check begins in the request state.
  assign seek_stopped = seek_state_q inside {SEEK_REQUEST, SEEK_RUN, SEEK_WRITE, SEEK_REPORT}
      && seek_seen && state_i[seek_channel_q] == CH_STOPPED;

  assign seek_req = '{
          channel: seek_channel_q,
          tag: seek_tag_q,
          code: ram_lfsr_code,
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
      SEEK_REQUEST: seek_state_d = seek_stopped ? SEEK_IDLE : SEEK_RUN;
      SEEK_RUN: begin
        if (seek_stopped) begin
          seek_state_d = SEEK_IDLE;
        end else if (seek_result_valid) begin
          if (seek_current) begin
            seek_state_d = SEEK_WRITE;
          end else begin
            seek_result_ready = 1'b1;
            seek_state_d      = SEEK_IDLE;
          end
        end
      end
      SEEK_WRITE: begin
        if (seek_stopped) begin
          seek_state_d = SEEK_IDLE;
        end else if (seek_write) begin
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
      done_valid_q <= seek_state_q == SEEK_REPORT && seek_current && seek_seen && !seek_stopped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seek_state_q == SEEK_POP) begin
      seek_channel_q <= queue_head;
    end
    if (seek_read) begin
      seek_tag_q <= start_tag_q[seek_channel_q];
    end
    if (seek_state_q == SEEK_REQUEST) begin
      seek_stream_q <= ram_rdata.stream;
      seek_weil_q   <= ram_stream_code.weil;
      seek_table_q  <= ram_stream_code.weil_table;
      seek_prime_q  <= table_status_o[ram_stream_code.weil_table].prime;
    end
  end

  logic lfsr_result_valid;
  logic direct_req_valid;
  logic direct_req_ready;
  logic direct_result_valid;

  assign direct_req_valid  = seek_state_q == SEEK_REQUEST && ram_rdata.stream && !seek_stopped;
  assign seek_result_valid = seek_stream_q ? direct_result_valid : lfsr_result_valid;

  mrj_trk_codegen_seek u_seek (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (seek_req_valid),
      .req_ready_o   (seek_req_ready),
      .req_i         (seek_req),
      .abort_i       (seek_stopped),
      .result_valid_o(lfsr_result_valid),
      .result_ready_i(seek_result_ready && !seek_stream_q),
      .result_o      (seek_result)
  );

  mrj_trk_codegen_direct u_direct (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (direct_req_valid),
      .req_ready_o   (direct_req_ready),
      .code_i        (ram_stream_code),
      .start_chip_i  (ram_rdata.start_chip),
      .prime_i       (seek_prime_q),
      .abort_i       (seek_stopped),
      .result_valid_o(direct_result_valid),
      .result_ready_i(seek_result_ready && seek_stream_q),
      .result_o      (direct_result),
      .req_o         (direct_req),
      .addr_o        (direct_addr),
      .gnt_i         (direct_gnt),
      .rdata_i       (direct_rdata)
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
  logic fetched_stream_q;
  logic [StreamW-1:0] fetched_body_q;
  trk_lfsr_body_t fetched_lfsr;
  trk_stream_body_t fetched_code;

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
      fetched_stream_q <= ram_rdata.stream;
      fetched_body_q   <= ram_rdata.body[StreamW-1:0];
    end
  end

  assign fetched_lfsr = trk_lfsr_body_t'(fetched_body_q[LfsrW-1:0]);
  assign fetched_code = trk_stream_body_t'(fetched_body_q);

  // LFSR window advance, which stands still during Weil and memory-code visits
  logic active_stream_q;
  logic writeback_valid;
  logic writeback_ready_q;
  trk_chip_window_t lfsr_window;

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
      .load_state_i (fetched_lfsr.state),
      .load_code_i  (fetched_lfsr.code),
      .start_i      (start_i),
      .step_valid_i (step_valid_i && !active_stream_q),
      .step_i       (step_i),
      .end_i        (end_i),
      .window_o     (lfsr_window),
      .state_valid_o(writeback_valid),
      .state_o      (writeback_state)
  );

  // Weil and memory-code streams. The primed entry waits here like the LFSR
  // one, and the active streams fill only between a visit's first and last
  // clock.
  logic primed_stream_q;
  trk_stream_body_t primed_code_q;
  logic running_q;
  trk_stream_code_t active_code_q;
  logic stream_load;
  trk_stream_body_t stream_load_body;
  logic [ChipStepW-1:0] stream_step;
  logic [1:0] active_req;
  logic [1:0][StreamAddrW-1:0] active_addr;
  logic [1:0] active_gnt;
  logic [ResidueWordW-1:0] active_rdata;
  logic [1:0][StreamChips-1:0] active_chips;
  trk_stream_state_t [1:0] active_state;
  logic [1:0] unused_full;
  trk_chip_window_t stream_window;

  always_ff @(posedge clk_i) begin
    if (load) begin
      primed_stream_q <= fetched_stream_q;
      primed_code_q   <= fetched_code;
    end
  end

  assign stream_load      = start_i && (load ? fetched_stream_q : primed_stream_q);
  assign stream_load_body = load ? fetched_code : primed_code_q;
  assign stream_step      = running_q && step_valid_i ? step_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_stream_q <= 1'b0;
      running_q       <= 1'b0;
    end else begin
      if (start_i) begin
        active_stream_q <= load ? fetched_stream_q : primed_stream_q;
        running_q       <= load ? fetched_stream_q : primed_stream_q;
      end else if (end_i) begin
        running_q <= 1'b0;
      end
    end
  end

  // The prime cannot change while a channel uses its table
  logic [ChipW-1:0] active_prime_q;

  always_ff @(posedge clk_i) begin
    if (stream_load) begin
      active_code_q  <= stream_load_body.code;
      active_prime_q <= table_status_o[stream_load_body.code.weil_table].prime;
    end
  end

  for (genvar stream = 0; stream < 2; stream++) begin : g_stream
    mrj_trk_codegen_stream #(
        .Second(stream == 1)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .code_i      (active_code_q),
        .prime_i     (active_prime_q),
        .load_i      (stream_load),
        .load_state_i(stream_load_body.streams[stream]),
        .fill_i      (running_q && (stream == 0 || active_code_q.weil)),
        .window_i    (running_q && (stream == 0 || active_code_q.weil)),
        .step_i      (stream == 0 || active_code_q.weil ? stream_step : '0),
        .req_o       (active_req[stream]),
        .addr_o      (active_addr[stream]),
        .gnt_i       (active_gnt[stream]),
        .rdata_i     (active_rdata),
        .chips_o     (active_chips[stream]),
        .full_o      (unused_full[stream]),
        .state_o     (active_state[stream])
    );
  end

  assign stream_window = active_chips[0][WindowChips-1:0] ^ active_chips[1][WindowChips-1:0];
  assign window_o      = active_stream_q ? stream_window : lfsr_window;

  always_ff @(posedge clk_i) begin
    if (end_i) begin
      writeback_stream_q  <= active_stream_q;
      writeback_streams_q <= active_state;
    end
  end

  // Reads of the code RAMs. The active streams come first, then the seek,
  // and APB takes what is left.
  logic [1:0] active_table;
  logic [1:0] direct_table;
  logic memory_req;
  logic [StreamAddrW-1:0] memory_addr;
  logic memory_gnt;
  logic [ResidueWordW-1:0] memory_rdata;
  logic [ResidueTables-1:0] table_req;
  logic [ResidueTables-1:0][ResidueAddrW-1:0] table_addr;
  logic [ResidueTables-1:0] table_gnt;
  logic [ResidueTables-1:0][ResidueWordW-1:0] table_rdata;
  logic [3:0] reader_req;
  logic [3:0][StreamAddrW-1:0] reader_addr;
  logic [3:0][1:0] reader_target;
  logic [3:0] reader_gnt;

  // Target of each reader: 0 the memory-code RAM, 1 and 2 the tables
  assign active_table = active_code_q.weil ? 2'd1 + 2'(active_code_q.weil_table) : 2'd0;
  assign direct_table = seek_weil_q ? 2'd1 + 2'(seek_table_q) : 2'd0;

  assign reader_req    = {direct_req, active_req};
  assign reader_addr   = {direct_addr, active_addr};
  assign reader_target = {direct_table, direct_table, active_table, active_table};

  logic [3:0] reader_won;

  always_comb begin
    logic [3:0] taken;

    taken       = '0;
    reader_won  = '0;
    memory_req  = 1'b0;
    memory_addr = '0;
    table_req   = '0;
    table_addr  = '0;
    for (int reader = 0; reader < 4; reader++) begin
      if (reader_req[reader] && !taken[reader_target[reader]]) begin
        taken[reader_target[reader]] = 1'b1;
        reader_won[reader] = 1'b1;
        if (reader_target[reader] == 2'd0) begin
          memory_req  = 1'b1;
          memory_addr = reader_addr[reader];
        end else begin
          table_req[reader_target[reader]-1]  = 1'b1;
          table_addr[reader_target[reader]-1] = ResidueAddrW'(reader_addr[reader]);
        end
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < 4; reader++) begin
      unique case (reader_target[reader])
        2'd0:    reader_gnt[reader] = reader_won[reader] && memory_gnt;
        2'd1:    reader_gnt[reader] = reader_won[reader] && table_gnt[0];
        default: reader_gnt[reader] = reader_won[reader] && table_gnt[1];
      endcase
    end
  end

  assign active_gnt   = reader_gnt[1:0];
  assign direct_gnt   = reader_gnt[3:2];
  assign active_rdata = active_code_q.weil ? table_rdata[active_code_q.weil_table] : memory_rdata;
  assign direct_rdata = seek_weil_q ? table_rdata[seek_table_q] : memory_rdata;

  // Code accesses over APB, split by space
  logic memory_valid;
  logic memory_ready;
  logic memory_rvalid;
  logic [ApbDataW-1:0] memory_rdata_apb;
  logic residue_valid;
  logic residue_ready;
  logic residue_rvalid;
  logic [ApbDataW-1:0] residue_rdata;
  logic residue_space;

  assign residue_space = code_valid_i && code_i.space == CODE_SPACE_RESIDUE;
  assign memory_valid  = code_valid_i && !residue_space;
  assign residue_valid = residue_space;
  assign code_ready_o  = residue_space ? residue_ready : memory_ready;
  assign code_rvalid_o = memory_rvalid || residue_rvalid;
  assign code_rdata_o  = residue_rvalid ? residue_rdata : memory_rdata_apb;

  mrj_trk_codegen_memory u_memory (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stream_req_i  (memory_req),
      .stream_addr_i (memory_addr),
      .stream_gnt_o  (memory_gnt),
      .stream_rdata_o(memory_rdata),
      .code_valid_i  (memory_valid),
      .code_ready_o  (memory_ready),
      .code_i        (code_i),
      .code_rvalid_o (memory_rvalid),
      .code_rdata_o  (memory_rdata_apb)
  );

  mrj_trk_codegen_tables u_tables (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .build_valid_i(table_build_valid_i),
      .build_ready_o(table_build_ready_o),
      .build_i      (table_build_i),
      .status_o     (table_status_o),
      .read_req_i   (table_req),
      .read_addr_i  (table_addr),
      .read_gnt_o   (table_gnt),
      .rdata_o      (table_rdata),
      .code_valid_i (residue_valid),
      .code_ready_o (residue_ready),
      .code_i       (code_i),
      .code_rvalid_o(residue_rvalid),
      .code_rdata_o (residue_rdata)
  );

  // Fields that other units use
  logic unused_start;
  logic unused_visit;

  assign unused_start = ^chan_start_i.cfg;
  assign unused_visit = ^{visit_i.first, visit_i.first_sample, visit_i.tic, visit_i.last};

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
  `MRJ_ASSERT(DirectTaken, direct_req_valid |-> direct_req_ready)
  `MRJ_ASSERT(ResultInRun, seek_result_valid |-> seek_state_q inside {SEEK_RUN, SEEK_WRITE})
  `MRJ_ASSERT(
      SeekReadOfActive,
      direct_req != '0 |-> seek_current && (!seek_seen || state_i[seek_channel_q] != CH_STOPPED))
  `MRJ_ASSERT(
      ResultOfSeek,
      lfsr_result_valid |-> seek_result.channel == seek_channel_q && seek_result.tag == seek_tag_q)
  `MRJ_COVER(RestartWhileQueued, start_take && queued_q[chan_start_i.channel])
  `MRJ_COVER(SeekDropped, seek_state_q == SEEK_RUN && seek_result_valid && !seek_current)
  `MRJ_COVER(ReportWaits, seek_state_q == SEEK_REPORT && seek_current && !seek_seen)
  `MRJ_COVER(SeekStopped, seek_stopped && seek_state_q == SEEK_RUN)
  `MRJ_COVER(QueuedSeekStopped, seek_stopped && seek_state_q == SEEK_REQUEST)
  `MRJ_COVER(WriteBackDropped, access_i.write && !writeback_keep)
  `MRJ_COVER(StartHeld, chan_start_valid_i && !chan_start_ready_o)
  `MRJ_COVER(FetchBeforeStart, fetch_q && primed_q)
  `MRJ_COVER(LoadAtStart, load && start_i)
  `MRJ_ASSERT(OneAccessBoth, !(memory_rvalid && residue_rvalid))
  `MRJ_ASSERT(StreamStep, running_q && step_valid_i |-> step_i <= ChipStepW'(StreamStepsMax))
  `MRJ_COVER(StreamVisit, start_i && stream_load)
  `MRJ_COVER(SeekWaitsForVisit, |(direct_req & ~direct_gnt))

`ifdef MRJ_ASSERTIONS_ON
  // Channel of the visit state on its way from the fetch to the streams
  logic [ChannelW-1:0] fetch_channel_q;
  logic [ChannelW-1:0] fetched_channel_q;
  logic [ChannelW-1:0] primed_channel_q;
  logic [ChannelW-1:0] active_channel_q;

  always_ff @(posedge clk_i) begin
    if (access_i.fetch) begin
      fetch_channel_q <= access_i.fetch_channel;
    end
    if (fetch_q) begin
      fetched_channel_q <= fetch_channel_q;
    end
    if (load) begin
      primed_channel_q <= fetched_channel_q;
    end
    if (start_i) begin
      active_channel_q <= load ? fetched_channel_q : primed_channel_q;
    end
  end

  // An overrun stops every channel while the visits already commanded still
  // run, so builds that reach it leave the check out
`ifndef MRJ_TRK_FAST_STROBES
  `MRJ_ASSERT(VisitReadOfActive, active_req != '0 |-> state_i[active_channel_q] != CH_STOPPED)
`endif
`endif

endmodule
