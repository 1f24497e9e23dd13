// Visit order and block bound of the tracking sequencer

`include "mrj_formal.svh"

module mrj_trk_visit_checks
  import mrj_trk_pkg::*;
#(
    parameter bit Spaced = 1'b1,
    parameter int unsigned StartGap = 26
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                start_valid_i,
    input trk_state_access_t                   access_i,
    input logic                                block_valid_i,
    input logic              [NumChannels-1:0] listed_i,
    input logic                                flush_i,
    input logic                                flush_allowed_i,
    input logic                                block_done_valid_i,
    input logic                                overrun_i
);

  localparam int unsigned AgeW = 8;
  localparam int unsigned CountW = 12;
  localparam int unsigned BlockGap = 20;

  // A fetched visit is written back in the frame after its own. The cut
  // clocks of the visit before and of its own stretch that by two cycles.
  localparam int unsigned WriteBackMax = VisitClocks + VisitLead + WriteBackDelay + 2;

  // Fetched visits per channel, and their age
  logic [NumChannels-1:0] fetch;
  logic [NumChannels-1:0] write;
  logic [NumChannels-1:0][1:0] outstanding_q;
  logic [NumChannels-1:0][AgeW-1:0] age_q;
  logic [NumChannels-1:0][AgeW-1:0] since_write_q;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      fetch[channel] = access_i.fetch && access_i.fetch_channel == ChannelW'(channel);
      write[channel] = access_i.write && access_i.write_channel == ChannelW'(channel);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      age_q         <= '0;
      since_write_q <= '1;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        outstanding_q[channel] <= outstanding_q[channel] + 2'(fetch[channel]) - 2'(write[channel]);

        if (fetch[channel]) begin
          age_q[channel] <= AgeW'(1);
        end else if (age_q[channel] != '1) begin
          age_q[channel] <= age_q[channel] + 1'b1;
        end

        if (write[channel]) begin
          since_write_q[channel] <= AgeW'(1);
        end else if (since_write_q[channel] != '1) begin
          since_write_q[channel] <= since_write_q[channel] + 1'b1;
        end
      end
    end
  end

  // Blocks and their visits
  logic waiting_q;
  logic flush_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] limit_q;
  logic [AgeW-1:0] gap_q;
  logic [$clog2(NumChannels+1)-1:0] listed_count_q;
  logic [$clog2(NumChannels+1)-1:0] listed_count;
  logic [$clog2(NumChannels+1)-1:0] visits_q;
  logic [AgeW-1:0] since_start_q;

  always_comb begin
    listed_count = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      listed_count = listed_count + $bits(listed_count)'(listed_i[channel]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q      <= 1'b0;
      count_q        <= '0;
      limit_q        <= '0;
      gap_q          <= '1;
      listed_count_q <= '0;
      visits_q       <= '0;
      flush_q        <= 1'b0;
      since_start_q  <= '1;
    end else begin
      flush_q <= flush_i;
      if (start_valid_i) begin
        since_start_q <= AgeW'(1);
      end else if (since_start_q != '1) begin
        since_start_q <= since_start_q + 1'b1;
      end

      if (block_valid_i) begin
        waiting_q <= 1'b1;
        count_q <= CountW'(1);
        limit_q <= CountW'(VisitClocksCut) * CountW'(listed_count) + CountW'(VisitOverheadMax);
        listed_count_q <= listed_count;
        visits_q <= '0;
      end else if (block_done_valid_i) begin
        waiting_q <= 1'b0;
      end else if (waiting_q && count_q != '1) begin
        count_q <= count_q + 1'b1;
      end

      if (access_i.fetch && waiting_q && visits_q != '1) begin
        visits_q <= visits_q + 1'b1;
      end

      if (block_done_valid_i) begin
        gap_q <= AgeW'(1);
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // Corr gives the cut clock only after a visit, for one cycle
  `MRJ_ASSUME(CutClockAfterVisit, !rst_ni || !flush_i || (flush_allowed_i && !flush_q))

  // Visit order, with any block spacing
  `MRJ_PROVE(FetchAfterWriteBack,
             !rst_ni || !access_i.fetch || outstanding_q[access_i.fetch_channel] == '0)
  `MRJ_PROVE(WriteBackOfFetched,
             !rst_ni || !access_i.write || outstanding_q[access_i.write_channel] != '0)

  if (Spaced) begin : g_spaced
    // Starts no closer than ctrl issues them. A start ends its APB access
    // only after the configuration reads, the checks and the offer to the
    // four units, and the next access needs a setup cycle, so 26 cycles.
    `MRJ_ASSUME(StartAfterStart, !rst_ni || !start_valid_i || 32'(since_start_q) >= StartGap)

    // Blocks no closer than the sample strobes allow
    `MRJ_ASSUME(BlockAfterVisits,
                !rst_ni || !block_valid_i || (!waiting_q && 32'(gap_q) >= BlockGap))

    // Write-back in the next frame, block bound, and no overrun
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      `MRJ_PROVE(WriteBackInTime,
                 !rst_ni || outstanding_q[channel] == '0 || 32'(age_q[channel]) <= WriteBackMax)
    end
    `MRJ_PROVE(BlockDoneOfBlock, !rst_ni || !block_done_valid_i || waiting_q)
    `MRJ_PROVE(BlockBound, !rst_ni || !waiting_q || count_q <= limit_q)
    `MRJ_PROVE(BlockBoundVisited,
               !rst_ni || !block_done_valid_i ||
               count_q <= CountW'(VisitClocksCut) * CountW'(visits_q) + CountW'(VisitOverheadMax))
    `MRJ_PROVE(VisitsListed, !rst_ni || visits_q <= listed_count_q)
    `MRJ_PROVE(NoOverrun, !rst_ni || !overrun_i)

    `MRJ_REACH(BlockAtBound,
               rst_ni && block_done_valid_i && visits_q == 1 && count_q + 3 >= limit_q)
  end else begin : g_free
    // One channel back in the next block
    `MRJ_REACH(OwnFetchAfterWrite,
               rst_ni && access_i.fetch && since_write_q[access_i.fetch_channel] <= AgeW'(16))
  end

  logic unused_flush;
  assign unused_flush = ^{start_valid_i, since_start_q, flush_i, flush_allowed_i, flush_q,
                          overrun_i, age_q, limit_q, count_q};

endmodule
