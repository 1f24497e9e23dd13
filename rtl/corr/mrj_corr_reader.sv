// Slot reader. For each branch we read the frame's words once to find the block
// exponent and again to stream the L entries, shifted by it, followed by N - L
// zeros. A word of all eight banks holds sixteen consecutive segments of one
// branch, so the next frame's exponent words are read while a frame streams.

`include "mrj_assert.svh"

module mrj_corr_reader
  import mrj_pkg::*;
#(
    localparam int unsigned EntryW      = 2 * CohW,
    localparam int unsigned BankWordW   = 2 * EntryW,
    localparam int unsigned BankWordAW  = BankAddrW - 1,
    localparam int unsigned WordEntries = 2 * NumBanks,
    localparam int unsigned LaneW       = $clog2(NumLanes),
    localparam int unsigned EntryIdxW   = $clog2(WordEntries),
    localparam int unsigned WordIdxW    = 2,
    localparam int unsigned MagW        = CohW - 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic      [ SegCountW-1:0]                seg_count_i,
    input  fft_size_e                                 fft_size_i,
    input  logic                                      start_i,
    input  logic                                      slot_i,
    output logic                                      fetch_busy_o,
    output logic                                      rd_en_o,
    output logic      [BankWordAW-1:0]                rd_word_o,
    input  logic      [  NumBanks-1:0][BankWordW-1:0] rd_data_i,
    output logic                                      fft_valid_o,
    input  logic                                      fft_ready_i,
    output fft_in_t                                   fft_o,
    output logic                                      release_o,
    output logic                                      idle_o
);

  localparam logic [BranchW-1:0] LastBranch = BranchW'(NumBranches - 1);

  logic [WordIdxW-1:0] last_word;
  logic [ FftPosW-1:0] last_point;

  assign last_word  = WordIdxW'((seg_count_i - SegCountW'(1)) >> EntryIdxW);
  assign last_point = FftPosW'(fft_points(fft_size_i) - 1);

  // Fetch sequence: exponent words, then stream words, branch by branch
  logic fetch_d, fetch_q;
  logic fetch_stream_d, fetch_stream_q;
  logic [BranchW-1:0] fetch_branch_d, fetch_branch_q;
  logic [WordIdxW-1:0] fetch_word_d, fetch_word_q;
  logic                fetch_slot_q;

  logic                inflight_q;
  logic                inflight_stream_q;
  logic [WordIdxW-1:0] inflight_word_q;
  logic [   LaneW-1:0] inflight_lane_q;

  logic land_valid_d, land_valid_q;
  logic                               land_stream_q;
  logic [WordIdxW-1:0]                land_word_q;
  logic [   LaneW-1:0]                land_lane_q;
  logic [NumBanks-1:0][BankWordW-1:0] land_data_q;
  logic                               land_leave;

  logic sb_valid_d, sb_valid_q;
  logic [WordEntries-1:0][EntryW-1:0] sb_data_q;
  logic [    FftExpW-1:0]             sb_exp_q;
  logic                               sb_load;
  logic                               sb_consume;

  logic [       MagW-1:0]             exp_mask_q;

  logic                               issue;

  assign issue = fetch_q && !inflight_q && (!land_valid_q || !land_stream_q);

  always_comb begin
    fetch_d        = fetch_q;
    fetch_stream_d = fetch_stream_q;
    fetch_branch_d = fetch_branch_q;
    fetch_word_d   = fetch_word_q;

    if (issue) begin
      if (fetch_word_q == last_word) begin
        fetch_word_d   = '0;
        fetch_stream_d = !fetch_stream_q;
        if (fetch_stream_q) begin
          fetch_branch_d = fetch_branch_q + BranchW'(1);
          if (fetch_branch_q == LastBranch) begin
            fetch_d = 1'b0;
          end
        end
      end else begin
        fetch_word_d = fetch_word_q + WordIdxW'(1);
      end
    end

    if (start_i) begin
      fetch_d        = 1'b1;
      fetch_stream_d = 1'b0;
      fetch_branch_d = '0;
      fetch_word_d   = '0;
    end

    if (clear_i) begin
      fetch_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q           <= 1'b0;
      fetch_stream_q    <= 1'b0;
      fetch_branch_q    <= '0;
      fetch_word_q      <= '0;
      fetch_slot_q      <= 1'b0;
      inflight_q        <= 1'b0;
      inflight_stream_q <= 1'b0;
      inflight_word_q   <= '0;
      inflight_lane_q   <= '0;
    end else begin
      fetch_q           <= fetch_d;
      fetch_stream_q    <= fetch_stream_d;
      fetch_branch_q    <= fetch_branch_d;
      fetch_word_q      <= fetch_word_d;
      inflight_q        <= issue && !clear_i;
      inflight_stream_q <= fetch_stream_q;
      inflight_word_q   <= fetch_word_q;
      inflight_lane_q   <= fetch_branch_q[LaneW-1:0];
      if (start_i) begin
        fetch_slot_q <= slot_i;
      end
    end
  end

  // Two slots put slot 1 two words above slot 0 in every branch
  assign rd_en_o   = issue;
  assign rd_word_o = {fetch_branch_q, {fetch_slot_q, 1'b0} + fetch_word_q};

  // Landing register, the only thing the bank outputs drive
  always_comb begin
    land_valid_d = land_valid_q;
    if (land_leave) begin
      land_valid_d = 1'b0;
    end
    if (inflight_q) begin
      land_valid_d = 1'b1;
    end
    if (clear_i) begin
      land_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q  <= 1'b0;
      land_stream_q <= 1'b0;
      land_word_q   <= '0;
      land_lane_q   <= '0;
    end else begin
      land_valid_q <= land_valid_d;
      if (inflight_q) begin
        land_stream_q <= inflight_stream_q;
        land_word_q   <= inflight_word_q;
        land_lane_q   <= inflight_lane_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      land_data_q <= rd_data_i;
    end
  end

  // Undo the bank rotation: entry e of the word sits in bank (j + e) mod 8
  logic [WordEntries-1:0][EntryW-1:0] word_entries;
  logic [WordEntries-1:0][  MagW-1:0] entry_mask;
  logic [       MagW-1:0]             word_mask;

  for (genvar entry = 0; entry < WordEntries; entry++) begin : g_entry
    localparam int unsigned Half = entry / NumBanks;
    logic [    LaneW-1:0] bank;
    logic [SegCountW-1:0] segment;
    logic [     CohW-1:0] value_re;
    logic [     CohW-1:0] value_im;

    assign bank = land_lane_q + LaneW'(entry % NumBanks);
    assign word_entries[entry] = land_data_q[bank][Half*EntryW+:EntryW];
    assign segment = SegCountW'({land_word_q, EntryIdxW'(entry)});
    assign value_re = word_entries[entry][EntryW-1:CohW];
    assign value_im = word_entries[entry][CohW-1:0];

    // Bits below the sign that differ from it, for used entries only
    always_comb begin
      entry_mask[entry] = '0;
      if (segment < seg_count_i) begin
        entry_mask[entry] = (value_re[MagW-1:0] ^ {MagW{value_re[CohW-1]}}) |
                            (value_im[MagW-1:0] ^ {MagW{value_im[CohW-1]}});
      end
    end
  end

  always_comb begin
    word_mask = '0;
    for (int entry = 0; entry < WordEntries; entry++) begin
      word_mask |= entry_mask[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_mask_q <= '0;
    end else if (land_valid_q && !land_stream_q) begin
      exp_mask_q <= ((land_word_q == '0) ? '0 : exp_mask_q) | word_mask;
    end
  end

  logic [FftExpW-1:0] frame_exp;

  always_comb begin
    frame_exp = FftExpW'(MagW);
    for (int bit_index = 0; bit_index < MagW; bit_index++) begin
      if (exp_mask_q[bit_index]) begin
        frame_exp = FftExpW'(MagW - 1 - bit_index);
      end
    end
  end

  // Stream buffer
  assign sb_load = land_valid_q && land_stream_q && (!sb_valid_q || sb_consume);
  assign land_leave = land_valid_q && (!land_stream_q || sb_load);

  always_comb begin
    sb_valid_d = sb_valid_q;
    if (sb_consume) begin
      sb_valid_d = 1'b0;
    end
    if (sb_load) begin
      sb_valid_d = 1'b1;
    end
    if (clear_i) begin
      sb_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_valid_q <= 1'b0;
      sb_exp_q   <= '0;
    end else begin
      sb_valid_q <= sb_valid_d;
      if (sb_load) begin
        sb_exp_q <= frame_exp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_load) begin
      sb_data_q <= word_entries;
    end
  end

  // Frame stream
  logic [FftPosW-1:0] point_d, point_q;
  logic [BranchW-1:0] branch_d, branch_q;
  logic [FftExpW-1:0] exp_d, exp_q;
  logic                  point_used;
  logic                  can_emit;
  logic                  out_load;
  logic                  emit;
  logic    [FftExpW-1:0] point_exp;
  logic    [ EntryW-1:0] point_entry;
  fft_in_t               point;

  fft_in_t out_d, out_q;
  logic out_valid_d, out_valid_q;

  // Streams started and not yet ended; padding points wait for one too
  logic [1:0] streams_d, streams_q;
  logic stream_end;

  assign point_used = (SegCountW'(point_q) < seg_count_i);
  assign can_emit = (streams_q != '0) && (point_used ? sb_valid_q : 1'b1);
  assign out_load = !out_valid_q || fft_ready_i;
  assign emit = can_emit && out_load;
  assign sb_consume = emit && point_used &&
                      ((point_q[EntryIdxW-1:0] == '1) || (SegCountW'(point_q) == seg_count_i - SegCountW'(1)));

  assign point_exp = (point_q == '0) ? sb_exp_q : exp_q;
  assign point_entry = sb_data_q[point_q[EntryIdxW-1:0]];

  always_comb begin
    point = '0;
    if (point_used) begin
      point.re = point_entry[EntryW-1:CohW] <<< point_exp;
      point.im = point_entry[CohW-1:0] <<< point_exp;
    end
    point.branch    = branch_q;
    point.exp       = point_exp;
    point.first     = (point_q == '0);
    point.last      = (point_q == last_point);
    point.pass_last = (branch_q == LastBranch);
  end

  assign stream_end = emit && (point_q == last_point) && (branch_q == LastBranch);

  always_comb begin
    streams_d = streams_q + 2'(start_i) - 2'(stream_end);
    if (clear_i) begin
      streams_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streams_q <= '0;
    end else begin
      streams_q <= streams_d;
    end
  end

  always_comb begin
    point_d     = point_q;
    branch_d    = branch_q;
    exp_d       = exp_q;
    out_valid_d = out_valid_q;
    out_d       = out_q;

    if (emit) begin
      exp_d = point_exp;
      if (point_q == last_point) begin
        point_d  = '0;
        branch_d = (branch_q == LastBranch) ? '0 : branch_q + BranchW'(1);
      end else begin
        point_d = point_q + FftPosW'(1);
      end
    end

    if (out_load) begin
      out_valid_d = emit;
      if (emit) begin
        out_d = point;
      end
    end

    if (clear_i) begin
      point_d     = '0;
      branch_d    = '0;
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q     <= '0;
      branch_q    <= '0;
      exp_q       <= '0;
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      point_q     <= point_d;
      branch_q    <= branch_d;
      exp_q       <= exp_d;
      out_valid_q <= out_valid_d;
      out_q       <= out_d;
    end
  end

  assign fft_valid_o = out_valid_q;
  assign fft_o = out_q;
  assign release_o = out_valid_q && fft_ready_i && out_q.last && out_q.pass_last && !clear_i;
  assign fetch_busy_o = fetch_q;
  assign idle_o       = !fetch_q && !inflight_q && !land_valid_q && !sb_valid_q &&
                        (point_q == '0) && (branch_q == '0) && !out_valid_q && (streams_q == '0);

  `MRJ_ASSERT(StartWhenFree, start_i |-> !fetch_q)
  `MRJ_ASSERT(StreamsBounded, streams_q != 2'd3)
  `MRJ_ASSERT(LandingFree, inflight_q |-> !land_valid_q || land_leave)
  `MRJ_ASSERT(StreamWordInOrder, sb_consume |-> sb_valid_q)
  `MRJ_ASSERT(SegmentsFitFrame, fetch_q |-> 32'(seg_count_i) <= fft_points(fft_size_i))
  `MRJ_ASSERT(FftStable, fft_valid_o && !fft_ready_i && !clear_i |=> fft_valid_o && $stable(fft_o))
  `MRJ_ASSERT_KNOWN(FftValidKnown, fft_valid_o)
  `MRJ_ASSERT(FftKnown, fft_valid_o |-> !$isunknown(fft_o))

endmodule
