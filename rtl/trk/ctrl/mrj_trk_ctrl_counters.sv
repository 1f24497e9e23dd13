// TIC, overflow and timing counters of the tracking control unit

`include "mrj_assert.svh"

module mrj_trk_ctrl_counters
  import mrj_trk_pkg::*;
#(
    localparam int unsigned VisitMaxW = 12,
    localparam int unsigned OverflowW = 16
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               boundary_i,
    input  logic                               block_done_valid_i,
    input  trk_block_done_t                    block_done_i,
    input  logic                               dropped_i,
    input  logic                               update_time_valid_i,
    input  logic            [      StampW-1:0] update_time_i,
    input  logic                               clear_visit_max_i,
    input  logic                               clear_update_max_i,
    output logic            [SampleCountW-1:0] tic_count_o,
    output logic            [SampleCountW-1:0] tic_sample_o,
    output logic            [   OverflowW-1:0] overflow_o,
    output logic            [   VisitMaxW-1:0] visit_max_o,
    output logic            [      StampW-1:0] update_max_o,
    output logic            [      StampW-1:0] cycle_o
);

  logic [VisitMaxW-1:0] visit_cycles_q;
  logic tic_done;

  assign tic_done = block_done_valid_i && block_done_i.tic;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tic_count_o    <= '0;
      tic_sample_o   <= '0;
      overflow_o     <= '0;
      visit_cycles_q <= '0;
      visit_max_o    <= '0;
      update_max_o   <= '0;
      cycle_o        <= '0;
    end else begin
      cycle_o <= cycle_o + 1'b1;

      if (tic_done) begin
        tic_count_o  <= tic_count_o + 1'b1;
        tic_sample_o <= block_done_i.first_sample;
      end

      if (dropped_i && overflow_o != '1) begin
        overflow_o <= overflow_o + 1'b1;
      end

      // The input reports a block one cycle after the boundary strobe, so the
      // count starts at 2 in the cycle after that
      if (boundary_i) begin
        visit_cycles_q <= VisitMaxW'(2);
      end else if (visit_cycles_q != '1) begin
        visit_cycles_q <= visit_cycles_q + 1'b1;
      end

      if (clear_visit_max_i) begin
        visit_max_o <= block_done_valid_i ? visit_cycles_q : '0;
      end else if (block_done_valid_i && visit_cycles_q > visit_max_o) begin
        visit_max_o <= visit_cycles_q;
      end

      if (clear_update_max_i) begin
        update_max_o <= update_time_valid_i ? update_time_i : '0;
      end else if (update_time_valid_i && update_time_i > update_max_o) begin
        update_max_o <= update_time_i;
      end
    end
  end

  `MRJ_ASSERT_KNOWN(BoundaryKnown, boundary_i)
  `MRJ_ASSERT_KNOWN(UpdateTimeValidKnown, update_time_valid_i)
  `MRJ_ASSERT(UpdateTimeKnown, update_time_valid_i |-> !$isunknown(update_time_i))
  `MRJ_ASSERT(TicSampleKnown, tic_done |-> !$isunknown(block_done_i.first_sample))
  `MRJ_COVER(VisitMaxRaised, block_done_valid_i && visit_cycles_q > visit_max_o)
  `MRJ_COVER(OverflowSaturated, dropped_i && overflow_o == '1)

endmodule
