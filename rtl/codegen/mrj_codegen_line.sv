// Quarter-chip shift line and its two-chip feed. The feed holds the chip of the
// next quarter and one chip of look-ahead, so up to three quarters can enter the
// line each clock while the source delivers at most one chip a clock. The line
// itself is 2 NB flip-flops and nothing else, because it sits in the branch array.

`include "mrj_assert.svh"

module mrj_codegen_line
  import mrj_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic        [            1:0] start_quarter_i,
    input  subcarrier_e                   subcarrier_i,
    input  logic                          chip_valid_i,
    input  logic                          chip_i,
    output logic                          chip_take_o,
    input  logic        [      StepW-1:0] shift_i,
    output logic                          feed_full_o,
    output logic        [NumBranches-1:0] replica_o
);

  localparam int unsigned QuartersPerChip = 4;
  localparam int unsigned MaxShift = 3;

  logic [LineStages-1:0] line_d, line_q;
  logic head_valid_d, head_valid_q;
  logic ahead_valid_d, ahead_valid_q;
  logic head_d, head_q;
  logic ahead_d, ahead_q;
  logic [1:0] quarter_d, quarter_q;

  logic [QuartersPerChip-1:0] pattern;
  logic [2*QuartersPerChip-1:0] window;
  logic [MaxShift-1:0] feed;
  logic [LineStages+MaxShift-1:0] extended;
  logic [2:0] quarter_sum;
  logic pop;
  logic push;

  // Sub-carrier sign of each quarter, 1 is -1
  always_comb begin
    unique case (subcarrier_i)
      SUB_SINE:   pattern = 4'b1100;
      SUB_COSINE: pattern = 4'b0110;
      default:    pattern = 4'b0000;
    endcase
  end

  assign window = {pattern ^ {QuartersPerChip{ahead_q}}, pattern ^ {QuartersPerChip{head_q}}};

  always_comb begin
    for (int unsigned i = 0; i < MaxShift; i++) begin
      feed[i] = window[3'(quarter_q)+3'(i)];
    end
  end

  // Shift by 0 to 3 stages, appending the feed quarters
  assign extended = {feed, line_q};

  always_comb begin
    for (int unsigned stage = 0; stage < LineStages; stage++) begin
      unique case (shift_i)
        2'd1:    line_d[stage] = extended[stage+1];
        2'd2:    line_d[stage] = extended[stage+2];
        2'd3:    line_d[stage] = extended[stage+3];
        default: line_d[stage] = line_q[stage];
      endcase
    end
  end

  // The line is reset although it is datapath: the branches add a zero sample
  // times the tap between job start and prefill, and an unknown tap there would
  // spoil every accumulator in simulation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= line_d;
    end
  end

  for (genvar k = 0; k < NumBranches; k++) begin : g_tap
    assign replica_o[k] = line_q[2*k];
  end

  // Two-chip feed
  assign feed_full_o = head_valid_q && ahead_valid_q;
  assign quarter_sum = {1'b0, quarter_q} + {1'b0, shift_i};
  assign pop         = quarter_sum[2];
  assign push        = chip_valid_i && !flush_i && (!ahead_valid_q || pop);
  assign chip_take_o = push;

  always_comb begin
    head_valid_d  = head_valid_q;
    ahead_valid_d = ahead_valid_q;
    head_d        = head_q;
    ahead_d       = ahead_q;
    quarter_d     = quarter_sum[1:0];
    if (flush_i) begin
      head_valid_d  = 1'b0;
      ahead_valid_d = 1'b0;
      quarter_d     = start_quarter_i;
    end else if (pop) begin
      head_d        = ahead_q;
      head_valid_d  = ahead_valid_q;
      ahead_d       = chip_i;
      ahead_valid_d = push;
    end else if (push) begin
      if (!head_valid_q) begin
        head_d       = chip_i;
        head_valid_d = 1'b1;
      end else begin
        ahead_d       = chip_i;
        ahead_valid_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      ahead_valid_q <= 1'b0;
      head_q        <= 1'b0;
      ahead_q       <= 1'b0;
      quarter_q     <= '0;
    end else begin
      head_valid_q  <= head_valid_d;
      ahead_valid_q <= ahead_valid_d;
      head_q        <= head_d;
      ahead_q       <= ahead_d;
      quarter_q     <= quarter_d;
    end
  end

  `MRJ_ASSERT(ShiftOnlyWhenFull, shift_i != '0 |-> feed_full_o)
  `MRJ_ASSERT(NoShiftOnFlush, flush_i |-> shift_i == '0)
  `MRJ_ASSERT(FeedPacked, ahead_valid_q |-> head_valid_q)
  `MRJ_ASSERT_KNOWN(ShiftKnown, shift_i)

  `MRJ_COVER(ShiftAcrossChip, shift_i == 2'd3 && quarter_q == 2'd3)

endmodule
