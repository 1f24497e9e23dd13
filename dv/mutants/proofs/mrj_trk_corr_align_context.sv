// Sample aligner with the inputs the lane datapath gives it, for the equivalence proofs

module mrj_trk_corr_align_context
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

  // The proof starts in reset
  logic started_q = 1'b0;
  logic reset_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign reset_n = rst_ni && started_q;

  // Visit state, as the lanes keep it
  logic clock;
  logic last;
  logic idle_q;

  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      idle_q <= 1'b1;
    end else if (clock) begin
      idle_q <= last;
    end
  end

  // Legal inputs
  logic word_valid;
  trk_lane_word_t word;
  logic [LaneCountW-1:0] lanes;
  logic [LaneW-1:0] skip;
  logic [LaneCountW-1:0] taken;
  logic [LaneCountW-1:0] avail;
  logic [NumLanes-1:0][SampleW-1:0] samples;
  logic hold;
  logic flush;

  assign word_valid = word_valid_i && !hold;
  assign word = '{first: idle_q, last: word_i.last, samples: word_i.samples};
  assign lanes = (lanes_i == '0 || lanes_i > LaneCountW'(NumLanes)) ? LaneCountW'(NumLanes) : lanes_i;
  assign skip = (LaneCountW'(skip_i) < lanes) ? skip_i : '0;

  // The NCOs take every lane left in the flush. Elsewhere taken is left free,
  // which covers every count they give.
  assign flush = hold && !word_valid;
  assign taken = flush ? avail : taken_i;

  mrj_trk_corr_align u_align (
      .clk_i       (clk_i),
      .rst_ni      (reset_n),
      .word_valid_i(word_valid),
      .word_i      (word),
      .skip_i      (skip),
      .lanes_i     (lanes),
      .taken_i     (taken),
      .clock_o     (clock),
      .first_o     (first_o),
      .last_o      (last),
      .avail_o     (avail),
      .samples_o   (samples),
      .hold_o      (hold)
  );

  // The lanes read avail and samples only in a clock
  assign clock_o   = clock;
  assign last_o    = last;
  assign hold_o    = hold;
  assign avail_o   = clock ? avail : '0;
  assign samples_o = clock ? samples : '0;

endmodule
