// Background matcher of secondary-code sync
//
// The record path writes a channel's full sign window into the search RAM and we
// queue the channel. Searches run one at a time in arrival order. The channel's
// secondary code streams through a chip buffer, and every clock counts the window's
// mismatches at eight code phases, both polarities at once. We only keep how many
// candidates came within E + 2 and which one it was, which decides sync exactly like
// the best-and-runner-up rule, and write the result back into the channel's entry.

`include "mrj_assert.svh"

module mrj_trk_sync_match
  import mrj_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic             [    ChannelW-1:0] start_channel_i,
    input  logic                                snap_valid_i,
    input  logic             [    ChannelW-1:0] snap_channel_i,
    input  trk_sync_snap_t                      snap_i,
    input  logic                                result_read_i,
    input  logic             [    ChannelW-1:0] result_channel_i,
    output trk_sync_result_t                    result_o,
    output logic             [ NumChannels-1:0] open_o,
    output logic             [ NumChannels-1:0] done_o,
    output logic                                code_req_o,
    output logic             [SecWordAddrW-1:0] code_addr_o,
    input  logic                                code_gnt_i,
    input  logic             [    ApbDataW-1:0] code_rdata_i
);

  localparam int unsigned SearchW = $bits(trk_sync_search_t);
  localparam int unsigned SnapW = $bits(trk_sync_snap_t);
  localparam int unsigned Phases = 8;
  localparam int unsigned Candidates = 2 * Phases;
  localparam int unsigned CountW = $clog2(SecWindowMax + 1);
  localparam int unsigned WordChipsW = $clog2(ApbDataW + 1);
  localparam int unsigned ChipBufW = 96;
  localparam int unsigned LevelW = $clog2(ChipBufW + 1);
  localparam int unsigned PhaseW = SecPosW + 1;
  localparam int unsigned LimitW = CountW + 2;
  localparam int unsigned CyclesW = 12;

  // A read may be issued while the buffer after this clock's compare and the reads
  // in flight leave room for a whole word, so an append never overflows
  localparam logic [LevelW-1:0] ReadRoom = LevelW'(ChipBufW - ApbDataW);

  typedef enum logic [2:0] {
    M_IDLE,
    M_READ,
    M_LOAD,
    M_PREP,
    M_RUN,
    M_FINISH,
    M_WRITE
  } match_step_e;

  typedef logic [CountW-1:0] count_t;

  function automatic count_t popcount(logic [SecWindowMax-1:0] bits);
    logic [15:0][1:0] level1;
    logic [ 7:0][2:0] level2;
    logic [ 3:0][3:0] level3;
    logic [ 1:0][4:0] level4;
    for (int i = 0; i < 16; i++) begin
      level1[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < 8; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      level4[i] = {1'b0, level3[2*i]} + {1'b0, level3[2*i+1]};
    end
    return {1'b0, level4[0]} + {1'b0, level4[1]};
  endfunction

  match_step_e step_q;
  logic [ChannelW-1:0] channel_q;
  logic renewed_q;

  // Channel flags
  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0] done_q;
  logic [NumChannels-1:0] queued_q;
  logic push;
  logic pop;
  logic queue_valid;
  logic [ChannelW-1:0] queue_channel;

  // Search RAM
  logic ram_req;
  logic ram_we;
  logic [ChannelW-1:0] ram_addr;
  trk_sync_search_t ram_wdata;
  logic [SearchW-1:0] ram_mask;
  logic [SearchW-1:0] ram_rdata;
  trk_sync_search_t ram_entry;
  logic record_uses_ram;
  logic ram_grant;

  // Search settings
  logic [SecWindowMax-1:0] signs_q;
  logic [SecWindowMax-1:0] window_reversed;
  logic [SecWindowMax-1:0] width_mask_q;
  logic [SecPosW-1:0] len_minus_one_q;
  logic [SecSlotW-1:0] slot_q;
  logic [SecErrorsW-1:0] errors_q;
  logic [CountW-1:0] width_q;
  logic [LevelW-1:0] need_q;
  logic [LimitW-1:0] near_limit_q;
  logic signed [LimitW-1:0] inverted_near_q;
  logic signed [LimitW-1:0] inverted_exact_q;

  // Chip stream
  logic [SecSlotWordsW-1:0] word_index_q;
  logic [SecSlotWordsW-1:0] last_word;
  logic [WordChipsW-1:0] read_chips;
  logic read_issue;
  logic [ChipBufW-1:0] chips_q;
  logic [ChipBufW-1:0] chips_d;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic [LevelW-1:0] level_left;
  logic [LevelW-1:0] inflight_q;
  logic read1_valid_q;
  logic [WordChipsW-1:0] read1_chips_q;
  logic read2_valid_q;
  logic single_word;
  logic read_sent_q;
  logic reuse_q;
  logic append;
  logic [WordChipsW-1:0] read2_chips_q;
  logic [ApbDataW-1:0] word_q;
  logic [ApbDataW-1:0] word_mask;

  // Compare and merge
  logic [PhaseW-1:0] base_q;
  logic groups_done;
  logic compare_fire;
  logic [Phases-1:0][CountW-1:0] counts;
  logic counted_valid_q;
  logic [PhaseW-1:0] counted_base_q;
  logic [Phases-1:0][CountW-1:0] counted_q;
  logic [Phases-1:0] in_code;
  logic [Candidates-1:0] near;
  logic [Candidates-1:0] exact;
  logic group_any;
  logic group_many;
  logic group_exact;
  logic [$clog2(Candidates)-1:0] group_index;
  logic [1:0] hits_q;
  logic [SecPosW-1:0] best_phase_q;
  logic best_inverted_q;
  logic best_exact_q;
  trk_sync_result_t result_q;
  logic [SecPosW:0] last_sum;
  logic [CyclesW-1:0] cycles_q;

  // Flags of each channel. A start in the same cycle as a result wins, so a
  // finished search of the old run never marks the new run done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      done_q   <= '0;
      queued_q <= '0;
    end else begin
      if (pop) begin
        queued_q[queue_channel] <= 1'b0;
      end
      if (push) begin
        queued_q[snap_channel_i] <= 1'b1;
      end
      if (step_q == M_WRITE && ram_grant && !renewed_q) begin
        done_q[channel_q] <= 1'b1;
      end
      if (snap_valid_i) begin
        open_q[snap_channel_i] <= 1'b1;
        done_q[snap_channel_i] <= 1'b0;
      end
      if (result_read_i) begin
        open_q[result_channel_i] <= 1'b0;
        done_q[result_channel_i] <= 1'b0;
      end
      if (start_i) begin
        open_q[start_channel_i] <= 1'b0;
        done_q[start_channel_i] <= 1'b0;
      end
    end
  end

  assign open_o = open_q;
  assign done_o = done_q;

  // A channel already waiting in the queue reads its newest window when its turn comes
  assign push = snap_valid_i && (!queued_q[snap_channel_i] || (pop && queue_channel == snap_channel_i));
  assign pop = (step_q == M_IDLE) && queue_valid;

  mrj_trk_sync_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_channel_i(snap_channel_i),
      .pop_i         (pop),
      .valid_o       (queue_valid),
      .channel_o     (queue_channel)
  );

  // Search RAM, the record path first
  assign record_uses_ram = snap_valid_i || result_read_i;
  assign ram_grant = !record_uses_ram && (step_q == M_READ || step_q == M_WRITE);

  always_comb begin
    ram_req          = record_uses_ram || ram_grant;
    ram_we           = snap_valid_i || (step_q == M_WRITE);
    ram_addr         = channel_q;
    ram_wdata.snap   = snap_i;
    ram_wdata.result = result_q;
    ram_mask         = {{(SearchW - SnapW) {1'b1}}, {SnapW{1'b0}}};
    if (snap_valid_i) begin
      ram_we   = 1'b1;
      ram_addr = snap_channel_i;
      ram_mask = {{(SearchW - SnapW) {1'b0}}, {SnapW{1'b1}}};
    end else if (result_read_i) begin
      ram_we   = 1'b0;
      ram_addr = result_channel_i;
    end
  end

  mrj_ram_sp_mask #(
      .Words(NumChannels),
      .Width(SearchW)
  ) u_search_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .bmask_i(ram_mask),
      .rdata_o(ram_rdata)
  );

  assign ram_entry = trk_sync_search_t'(ram_rdata);
  assign result_o  = ram_entry.result;

  // Search steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= M_IDLE;
      channel_q <= '0;
      renewed_q <= 1'b0;
    end else begin
      unique case (step_q)
        M_IDLE: begin
          if (pop) begin
            channel_q <= queue_channel;
            renewed_q <= 1'b0;
            if (open_q[queue_channel]) begin
              step_q <= M_READ;
            end
          end
        end
        M_READ: begin
          if (ram_grant) begin
            step_q <= M_LOAD;
          end
        end
        M_LOAD:   step_q <= M_PREP;
        M_PREP:   step_q <= M_RUN;
        M_RUN: begin
          if (groups_done) begin
            step_q <= M_FINISH;
          end
        end
        M_FINISH: step_q <= renewed_q ? M_IDLE : M_WRITE;
        M_WRITE: begin
          if (ram_grant) begin
            step_q <= M_IDLE;
          end
        end
        default:  step_q <= M_IDLE;
      endcase

      // A restarted channel wrote a new window after we read ours
      if (snap_valid_i && snap_channel_i == channel_q && step_q != M_IDLE && step_q != M_READ) begin
        renewed_q <= 1'b1;
      end
    end
  end

  // Settings of the search. Sign i of the window (i = 0 the oldest) is compared
  // with chip f + i, so the window is reversed into signs_q.
  always_ff @(posedge clk_i) begin
    if (step_q == M_LOAD) begin
      signs_q         <= ram_entry.snap.window;
      len_minus_one_q <= ram_entry.snap.len_minus_one;
      slot_q          <= ram_entry.snap.slot;
      errors_q        <= ram_entry.snap.errors;
    end
    if (step_q == M_PREP) begin
      signs_q <= window_reversed >> (CountW'(SecWindowMax) - width_q);
      width_mask_q <= {SecWindowMax{1'b1}} >> (CountW'(SecWindowMax) - width_q);
      need_q           <= LevelW'(width_q) + ((len_minus_one_q < SecPosW'(Phases - 1)) ?
          LevelW'(len_minus_one_q) : LevelW'(Phases - 1));
      near_limit_q <= LimitW'(errors_q) + LimitW'(2);
      inverted_near_q <= LimitW'(width_q) - LimitW'(errors_q) - LimitW'(2);
      inverted_exact_q <= LimitW'(width_q) - LimitW'(errors_q);
    end
  end

  for (genvar i = 0; i < SecWindowMax; i++) begin : g_reverse
    assign window_reversed[i] = signs_q[SecWindowMax-1-i];
  end

  always_comb begin
    if (len_minus_one_q >= SecPosW'(SecWindowMax - 1)) begin
      width_q = CountW'(SecWindowMax);
    end else begin
      width_q = CountW'(len_minus_one_q) + 1'b1;
    end
  end

  // Chip stream. The code is read a word at a time from its slot, the last word
  // giving only the chips up to Ns, so the buffer holds the code repeated. A code
  // of one word is read once and then appended from word_q every clock, because
  // rereading it would fill the buffer with only Ns chips a clock.
  assign last_word = len_minus_one_q[SecPosW-1:5];
  assign single_word = (last_word == '0);
  assign read_chips = (word_index_q == last_word) ? WordChipsW'(len_minus_one_q[4:0]) + 1'b1
                                                   : WordChipsW'(ApbDataW);
  assign groups_done = (base_q > PhaseW'(len_minus_one_q));
  assign code_req_o = (step_q == M_PREP || step_q == M_RUN) && !groups_done &&
      !(single_word && read_sent_q) &&
      ({1'b0, level_left} + {1'b0, inflight_q} <= {1'b0, ReadRoom});
  assign code_addr_o = {slot_q, word_index_q};
  assign read_issue = code_req_o && code_gnt_i;
  assign compare_fire = (step_q == M_RUN) && !groups_done && (level_q >= need_q);

  assign word_mask = {ApbDataW{1'b1}} >> (WordChipsW'(ApbDataW) - read2_chips_q);

  always_comb begin
    chips_d    = chips_q;
    level_left = level_q;
    // A code shorter than eight chips ends after one compare with fewer chips
    if (compare_fire) begin
      chips_d    = chips_q >> Phases;
      level_left = (level_q > LevelW'(Phases)) ? level_q - LevelW'(Phases) : '0;
    end
    level_d = level_left;
    append = read2_valid_q ||
        (reuse_q && ({1'b0, level_left} + (LevelW + 1)'(read2_chips_q) <= (LevelW + 1)'(ChipBufW)));
    if (append) begin
      chips_d = chips_d | (ChipBufW'(word_q & word_mask) << level_left);
      level_d = level_left + LevelW'(read2_chips_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q       <= '0;
      inflight_q    <= '0;
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
      read_sent_q   <= 1'b0;
      reuse_q       <= 1'b0;
    end else if (step_q == M_LOAD) begin
      level_q       <= '0;
      inflight_q    <= '0;
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
      read_sent_q   <= 1'b0;
      reuse_q       <= 1'b0;
    end else begin
      level_q <= level_d;
      read1_valid_q <= read_issue;
      read2_valid_q <= read1_valid_q;
      read_sent_q <= read_sent_q || read_issue;
      reuse_q <= reuse_q || (read2_valid_q && single_word);
      inflight_q    <= inflight_q + (read_issue ? LevelW'(read_chips) : '0)
          - (read2_valid_q ? LevelW'(read2_chips_q) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    chips_q <= (step_q == M_LOAD) ? '0 : chips_d;
    if (step_q == M_LOAD) begin
      word_index_q <= '0;
    end else if (read_issue) begin
      word_index_q <= (word_index_q == last_word) ? '0 : word_index_q + 1'b1;
    end
    if (read_issue) begin
      read1_chips_q <= read_chips;
    end
    if (read1_valid_q) begin
      word_q        <= code_rdata_i;
      read2_chips_q <= read1_chips_q;
    end
  end

  // Mismatch counts of eight phases
  for (genvar phase = 0; phase < Phases; phase++) begin : g_count
    assign counts[phase] = popcount((chips_q[phase+:SecWindowMax] ^ signs_q) & width_mask_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_valid_q <= 1'b0;
    end else begin
      counted_valid_q <= compare_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == M_LOAD) begin
      base_q <= '0;
    end else if (compare_fire) begin
      base_q <= base_q + PhaseW'(Phases);
    end
    if (compare_fire) begin
      counted_base_q <= base_q;
      counted_q      <= counts;
    end
  end

  // Candidates within E + 2, plain in 0 to 7 and inverted in 8 to 15
  always_comb begin
    for (int phase = 0; phase < Phases; phase++) begin
      in_code[phase] = (counted_base_q + PhaseW'(phase)) <= PhaseW'(len_minus_one_q);
      near[phase] = in_code[phase] && (LimitW'(counted_q[phase]) <= near_limit_q);
      exact[phase] = (SecErrorsW + 1)'(counted_q[phase]) <= (SecErrorsW + 1)'(errors_q);
      near[Phases+phase] = in_code[phase] && ($signed({1'b0, LimitW'(counted_q[phase])}) >= $signed(
                                              {inverted_near_q[LimitW-1], inverted_near_q}));
      exact[Phases+phase] = $signed({1'b0, LimitW'(counted_q[phase])}) >=
          $signed({inverted_exact_q[LimitW-1], inverted_exact_q});
    end
    group_any   = |near;
    group_many  = |(near & (near - 1'b1));
    group_exact = |(near & exact);
    group_index = '0;
    for (int candidate = 0; candidate < Candidates; candidate++) begin
      if (near[candidate]) begin
        group_index = ($clog2(Candidates))'(candidate);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == M_LOAD) begin
      hits_q <= '0;
    end else if (counted_valid_q && group_any) begin
      if (group_many || hits_q != '0) begin
        hits_q <= 2'd2;
      end else begin
        hits_q          <= 2'd1;
        best_phase_q    <= SecPosW'(counted_base_q) + SecPosW'(group_index[2:0]);
        best_inverted_q <= group_index[3];
        best_exact_q    <= group_exact;
      end
    end
  end

  // Result, with pos of the newest sign: (f* + W - 1) mod Ns
  assign last_sum = {1'b0, best_phase_q} + (SecPosW + 1)'(width_q) - 1'b1;

  always_ff @(posedge clk_i) begin
    if (step_q == M_FINISH) begin
      result_q <= '0;
      if (hits_q == 2'd1 && best_exact_q) begin
        result_q.found <= 1'b1;
        result_q.inverted <= best_inverted_q;
        result_q.last_pos <= (last_sum > (SecPosW + 1)'(len_minus_one_q)) ?
            SecPosW'(last_sum - (SecPosW + 1)'(len_minus_one_q) - 1'b1) : SecPosW'(last_sum);
      end
    end
  end

  // Cycles from the pop, checked against ceil(Ns / 8) + 16
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (pop) begin
      cycles_q <= CyclesW'(1);
    end else if (step_q != M_IDLE) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  `MRJ_ASSERT_KNOWN(StepKnown, step_q)
  `MRJ_ASSERT_KNOWN(SnapValidKnown, snap_valid_i)
  `MRJ_ASSERT_KNOWN(ResultReadKnown, result_read_i)
  `MRJ_ASSERT_KNOWN(StartKnown, start_i)
  `MRJ_ASSERT(SnapKnown, snap_valid_i |-> !$isunknown({snap_channel_i, snap_i}))
  `MRJ_ASSERT(OneRecordUse, !(snap_valid_i && result_read_i))
  `MRJ_ASSERT(ReadOnlyDone, result_read_i |-> done_q[result_channel_i])
  `MRJ_ASSERT(BufferFits, 32'(level_d) <= ChipBufW)
  `MRJ_ASSERT(
      SearchCycles,
      step_q == M_WRITE && ram_grant |-> 32'(cycles_q) <= 32'(len_minus_one_q[SecPosW-1:3]) + 1 + 16)
  `MRJ_COVER(SearchFound, step_q == M_FINISH && hits_q == 2'd1 && best_exact_q)
  `MRJ_COVER(SearchTie, step_q == M_FINISH && hits_q == 2'd2)
  `MRJ_COVER(SearchRenewed, step_q == M_FINISH && renewed_q)
  `MRJ_COVER(SearchSkipped, pop && !open_q[queue_channel])
  `MRJ_COVER(MatcherWaitsForRam, (step_q == M_READ || step_q == M_WRITE) && record_uses_ram)

endmodule
