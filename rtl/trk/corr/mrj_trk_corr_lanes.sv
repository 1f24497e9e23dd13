// Lane datapath of the tracking correlator
//
// In each clock of a visit up to P lanes take consecutive samples, wipe off
// the carrier and multiply by the replica of each of the five taps. Ten adder
// trees sum the lane products into the channel's epoch sums. A cut closes the
// clock at the first lane of the new epoch and leaves the rest of the word to
// the next clock, so every clock adds into one epoch only.
//
// A clock that enters in cycle c takes its chip window in c + 1 and reaches
// the accumulators at the end of c + 3. The step, the cut and the state leave
// in c + 1, the fetched sums are taken in c + 3, and records and the visit's
// sums leave in c + 4.

`include "mrj_assert.svh"

module mrj_trk_corr_lanes
  import mrj_trk_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             word_valid_i,
    input  trk_lane_word_t                   word_i,
    input  trk_lane_visit_t                  visit_i,
    input  trk_lane_update_t                 update_i,
    output logic                             hold_o,
    output logic                             cut_o,
    output logic                             step_valid_o,
    output logic             [ChipStepW-1:0] step_o,
    input  trk_chip_window_t                 window_i,
    output logic                             state_valid_o,
    output trk_nco_state_t                   state_o,
    output logic                             sums_take_o,
    input  trk_sums_t                        sums_i,
    output logic                             sums_valid_o,
    output trk_sums_t                        sums_o,
    output logic                             record_valid_o,
    output trk_record_t                      record_o
);

  localparam int unsigned CodeW = LaneChipW + 4;
  localparam int unsigned TreeW = MixW + LaneCountW + 1;
  localparam int unsigned TreeInputs = NumLanes + 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic cut;
    logic entry;
  } beat_t;

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
    logic [EpochW-1:0]   epoch;
  } cut_t;

  // Visit settings, taken with the first word
  logic first_word;
  logic [ChannelW-1:0] channel_q, channel;
  logic [RunTagW-1:0] tag_q, tag;
  logic boc_q, boc;
  logic [OffsetW-1:0] near_q, near, far_q, far;

  assign first_word = word_valid_i && word_i.first;
  assign channel    = first_word ? visit_i.channel : channel_q;
  assign tag        = first_word ? visit_i.tag : tag_q;
  assign boc        = first_word ? visit_i.boc : boc_q;
  assign near       = first_word ? visit_i.offset_near : near_q;
  assign far        = first_word ? visit_i.offset_far : far_q;

  always_ff @(posedge clk_i) begin
    channel_q <= channel;
    tag_q     <= tag;
    boc_q     <= boc;
    near_q    <= near;
    far_q     <= far;
  end

  // Clock c: aligner and NCOs. Between visits the NCOs take the visit state in
  // every cycle, so that the late word valid does not select their inputs.
  logic clock;
  logic idle_q;
  logic clock_first;
  logic clock_last;
  logic [LaneCountW-1:0] avail;
  logic [LaneCountW-1:0] taken;
  logic cut;
  logic [EpochW-1:0] epoch;
  logic [NumLanes-1:0][SampleW-1:0] samples;
  logic [NumLanes-1:0] lane_old;
  logic [NumLanes-1:0][SectorW-1:0] lane_sector;
  logic [NumLanes-1:0][CodeW-1:0] lane_code;
  logic extra_history;

  mrj_trk_corr_align u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid_i),
      .word_i      (word_i),
      .skip_i      (visit_i.skip),
      .lanes_i     (visit_i.lanes),
      .taken_i     (taken),
      .clock_o     (clock),
      .first_o     (clock_first),
      .last_o      (clock_last),
      .avail_o     (avail),
      .samples_o   (samples),
      .hold_o      (hold_o)
  );

  mrj_trk_corr_nco u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clock_i        (clock),
      .load_i         (idle_q),
      .state_i        (visit_i.state),
      .code_len_i     (visit_i.code_len),
      .avail_i        (avail),
      .update_i       (update_i),
      .lane_old_o     (lane_old),
      .lane_sector_o  (lane_sector),
      .lane_code_o    (lane_code),
      .extra_history_o(extra_history),
      .taken_o        (taken),
      .cut_o          (cut),
      .epoch_o        (epoch),
      .step_valid_o   (step_valid_o),
      .step_o         (step_o),
      .state_o        (state_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else if (clock) begin
      idle_q <= clock_last;
    end
  end

  // Record fields of the cuts in flight. Two entries suffice because a cut is
  // never in a visit's last clock, so cuts are at least two clocks apart.
  beat_t beat0, beat1_q, beat2_q, beat3_q, beat4_q;
  cut_t [1:0] cut_q;
  logic cut_entry_q;

  assign beat0 = '{
          valid: clock,
          first: clock_first,
          last: clock_last,
          cut: cut,
          entry: cut_entry_q
      };

  always_ff @(posedge clk_i) begin
    if (cut) begin
      cut_q[cut_entry_q] <= '{channel: channel, tag: tag, epoch: epoch};
    end
  end

  logic [NumLanes-1:0] lane_valid1_q;
  logic [NumLanes-1:0][SampleW-1:0] sample1_q;
  logic [NumLanes-1:0][SectorW-1:0] sector1_q;
  logic [NumLanes-1:0][CodeW-1:0] code1_q;
  logic boc1_q;
  logic history1_q;
  logic [OffsetW-1:0] near1_q, far1_q;

  always_ff @(posedge clk_i) begin
    lane_valid1_q <= clock ? lane_old : '0;
    sample1_q     <= samples;
    sector1_q     <= lane_sector;
    code1_q       <= lane_code;
    boc1_q        <= boc;
    history1_q    <= extra_history;
    near1_q       <= near;
    far1_q        <= far;
  end

  // Clock c + 1: taps and mixer
  logic signed [NumLanes-1:0][MixW-1:0] mix_i, mix_q, mix_i2_q, mix_q2_q;
  logic [NumLanes-1:0][NumTaps-1:0] negate, negate2_q;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    mrj_trk_corr_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .valid_i        (lane_valid1_q[lane]),
        .sample_i       (sample1_q[lane]),
        .sector_i       (sector1_q[lane]),
        .code_i         (code1_q[lane]),
        .window_i       (window_i),
        .extra_history_i(history1_q),
        .boc_i          (boc1_q),
        .offset_near_i  (near1_q),
        .offset_far_i   (far1_q),
        .mix_i_o        (mix_i[lane]),
        .mix_q_o        (mix_q[lane]),
        .negate_o       (negate[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    mix_i2_q  <= mix_i;
    mix_q2_q  <= mix_q;
    negate2_q <= negate;
  end

  // Clock c + 2: the trees, which register only their sums to save the flops
  // of a middle level. A negated product is the inverted value plus one, and
  // the ones of all lanes enter the tree as one more operand.
  logic signed [NumTaps-1:0][TreeW-1:0] tree_i, tree_q;

  for (genvar index = 0; index < NumTaps; index++) begin : g_tap
    logic [TreeInputs-1:0][TreeW-1:0] operands_i, operands_q;
    logic [LaneCountW-1:0] ones;

    always_comb begin
      ones = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        ones = ones + LaneCountW'(negate2_q[lane][index]);
      end
    end

    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_operand
      assign operands_i[lane] = TreeW'(signed'(mix_i2_q[lane])) ^ {TreeW{negate2_q[lane][index]}};
      assign operands_q[lane] = TreeW'(signed'(mix_q2_q[lane])) ^ {TreeW{negate2_q[lane][index]}};
    end
    assign operands_i[NumLanes] = TreeW'(ones);
    assign operands_q[NumLanes] = TreeW'(ones);

    mrj_trk_corr_tree #(
        .Inputs(TreeInputs),
        .Width (TreeW)
    ) u_tree_i (
        .clk_i     (clk_i),
        .operands_i(operands_i),
        .sum_o     (tree_i[index])
    );

    mrj_trk_corr_tree #(
        .Inputs(TreeInputs),
        .Width (TreeW)
    ) u_tree_q (
        .clk_i     (clk_i),
        .operands_i(operands_q),
        .sum_o     (tree_q[index])
    );
  end

  // Accumulators, loaded with the fetched sums at a visit's first clock and
  // cleared after a cut
  trk_sums_t acc_q, acc_d;
  logic restart_q, restart_d;

  assign sums_take_o = beat3_q.valid && beat3_q.first;

  always_comb begin
    acc_d     = acc_q;
    restart_d = restart_q;
    if (beat3_q.valid) begin
      for (int index = 0; index < NumTaps; index++) begin
        if (beat3_q.first) begin
          acc_d[index].i = sums_i[index].i + CorrW'(signed'(tree_i[index]));
          acc_d[index].q = sums_i[index].q + CorrW'(signed'(tree_q[index]));
        end else if (restart_q) begin
          acc_d[index].i = CorrW'(signed'(tree_i[index]));
          acc_d[index].q = CorrW'(signed'(tree_q[index]));
        end else begin
          acc_d[index].i = acc_q[index].i + CorrW'(signed'(tree_i[index]));
          acc_d[index].q = acc_q[index].q + CorrW'(signed'(tree_q[index]));
        end
      end
      restart_d = beat3_q.cut;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  // Beat flags down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_q     <= '0;
      beat2_q     <= '0;
      beat3_q     <= '0;
      beat4_q     <= '0;
      restart_q   <= 1'b0;
      cut_entry_q <= 1'b0;
    end else begin
      beat1_q     <= beat0;
      beat2_q     <= beat1_q;
      beat3_q     <= beat2_q;
      beat4_q     <= beat3_q;
      restart_q   <= restart_d;
      cut_entry_q <= cut_entry_q ^ cut;
    end
  end

  // Outputs
  assign cut_o = beat1_q.valid && beat1_q.cut;
  assign state_valid_o = beat1_q.valid && beat1_q.last;
  assign sums_valid_o = beat4_q.valid && beat4_q.last;
  assign sums_o = acc_q;
  assign record_valid_o = beat4_q.valid && beat4_q.cut && cut_q[beat4_q.entry].epoch != '0;
  assign record_o = '{
          channel: cut_q[beat4_q.entry].channel,
          tag: cut_q[beat4_q.entry].tag,
          epoch: cut_q[beat4_q.entry].epoch,
          stamp: '0,
          sums: acc_q
      };

  logic unused_first;
  assign unused_first = beat4_q.first;

  // Assertions
  `MRJ_ASSERT_KNOWN(BeatKnown, {beat0.valid, beat0.first, beat0.last, beat0.cut})
  `MRJ_ASSERT_KNOWN(StepKnown, {step_valid_o, step_o})
  `MRJ_ASSERT_KNOWN(OutputValidKnown, {state_valid_o, sums_valid_o, record_valid_o, hold_o})
  `MRJ_ASSERT_KNOWN(SumsKnown, sums_valid_o ? sums_o : '0)
  `MRJ_ASSERT_KNOWN(FetchedSumsKnown, sums_take_o ? sums_i : '0)
  `MRJ_ASSERT(CutNotLast, beat0.cut |-> !beat0.last)
  `MRJ_ASSERT(CutsApart, beat0.cut |-> !(beat1_q.valid && beat1_q.cut))
  `MRJ_ASSERT(RecordNotWithSums, !(record_valid_o && sums_valid_o))
  `MRJ_ASSERT(FirstAfterLast, beat0.first |-> !hold_o)
  `MRJ_ASSERT(FirstWhenIdle, clock |-> clock_first == idle_q)

  `MRJ_COVER(RecordOut, record_valid_o)
  `MRJ_COVER(CutInFirstClock, beat0.cut && beat0.first)
  `MRJ_COVER(CutInLastWord, beat0.cut && word_valid_i && word_i.last)

endmodule
