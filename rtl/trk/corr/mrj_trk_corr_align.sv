// Sample aligner of the lane datapath
//
// Lane k of a clock takes the k-th sample not yet processed, so the lanes read
// a window over the previous lane word and the current one from a pointer.
// A start skips the first samples of its word, and a cut leaves the lanes from
// the new epoch to the next clock, which moves the pointer back into the
// previous word. The samples still held after the visit's last word are taken
// in one more clock, the flush, in which no word may arrive.

`include "mrj_assert.svh"

module mrj_trk_corr_align
  import mrj_trk_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         word_valid_i,
    input  trk_lane_word_t                               word_i,
    input  logic           [     LaneW-1:0]              skip_i,
    input  logic           [LaneCountW-1:0]              lanes_i,
    input  logic           [LaneCountW-1:0]              taken_i,
    output logic                                         clock_o,
    output logic                                         first_o,
    output logic                                         last_o,
    output logic           [LaneCountW-1:0]              avail_o,
    output logic           [  NumLanes-1:0][SampleW-1:0] samples_o,
    output logic                                         hold_o
);

  localparam int unsigned PointerW = LaneShiftW + 1;

  logic [NumLanes-1:0][SampleW-1:0] previous_q;
  logic [PointerW-1:0] pointer_q, pointer_d, pointer;
  logic [LaneCountW-1:0] lanes_q, lanes;
  logic hold_q, hold_d;
  logic flush;
  logic [PointerW-1:0] span;

  // Pointer into the previous word (below P) or the current one
  assign flush = hold_q && !word_valid_i;
  assign lanes = (word_valid_i && word_i.first) ? lanes_i : lanes_q;
  assign span  = word_valid_i ? PointerW'(2) * PointerW'(lanes) : PointerW'(lanes);

  always_comb begin
    if (word_valid_i && word_i.first) begin
      pointer = PointerW'(lanes_i) + PointerW'(skip_i);
    end else begin
      pointer = pointer_q;
    end
  end

  assign clock_o = word_valid_i || flush;
  assign first_o = word_valid_i && word_i.first;

  always_comb begin
    if (span - pointer > PointerW'(lanes)) begin
      avail_o = lanes;
    end else begin
      avail_o = LaneCountW'(span - pointer);
    end
  end

  // Lane samples
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [PointerW-1:0] index;
    logic [PointerW-1:0] offset;

    assign index  = pointer + PointerW'(lane);
    assign offset = index - PointerW'(lanes);

    always_comb begin
      samples_o[lane] = '0;
      if (index < PointerW'(lanes)) begin
        for (int position = 0; position < NumLanes; position++) begin
          if (index == PointerW'(position)) begin
            samples_o[lane] = previous_q[position];
          end
        end
      end else begin
        for (int position = 0; position < NumLanes; position++) begin
          if (offset == PointerW'(position)) begin
            samples_o[lane] = word_i.samples[position];
          end
        end
      end
    end
  end

  // Advance by the lanes taken, and by one word when a word arrived
  always_comb begin
    pointer_d = pointer_q;
    hold_d    = hold_q;
    if (word_valid_i) begin
      pointer_d = pointer + PointerW'(taken_i) - PointerW'(lanes);
      hold_d    = word_i.last && (pointer + PointerW'(taken_i) < PointerW'(2) * PointerW'(lanes));
    end else if (flush) begin
      pointer_d = pointer + PointerW'(taken_i);
      hold_d    = 1'b0;
    end
  end

  assign last_o = (word_valid_i && !hold_d && word_i.last) || flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      previous_q <= word_i.samples;
    end
    pointer_q <= pointer_d;
    lanes_q   <= lanes;
  end

  assign hold_o = hold_q;

  // Assertions
  `MRJ_ASSERT_KNOWN(WordValidKnown, word_valid_i)
  `MRJ_ASSERT(NoWordInFlush, hold_q |-> !word_valid_i)
  `MRJ_ASSERT(LanesInRange,
              word_valid_i && word_i.first |-> lanes_i != '0 && lanes_i <= LaneCountW'(NumLanes))
  `MRJ_ASSERT(SkipBelowLanes, word_valid_i && word_i.first |-> LaneCountW'(skip_i) < lanes_i)
  `MRJ_ASSERT(PreviousWordTaken, word_valid_i |-> pointer + PointerW'(taken_i) >= PointerW'(lanes))
  `MRJ_ASSERT(FlushTakesAll, flush |-> taken_i == avail_o)

  `MRJ_COVER(FlushSeen, flush)
  `MRJ_COVER(StartSkip, word_valid_i && word_i.first && skip_i != '0)

endmodule
