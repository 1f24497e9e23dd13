// Sample input of the tracking engine
//
// Every strobe is counted and written into the sample buffer, which holds two
// blocks in two banks: one bank fills while the visits read the block in the
// other. A bank row is one lane word of P samples, so a visit gets its word
// from one registered read a clock. The lane and word counters form the block
// position, and the last position ends the block and starts the next bank.

`include "mrj_assert.svh"

module mrj_trk_input
  import mrj_trk_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               sample_valid_i,
    input  logic            [     SampleW-1:0] sample_i,
    input  trk_rate_e                          rate_i,
    input  logic            [  TicPeriodW-1:0] tic_period_i,
    input  logic                               rate_write_i,
    input  logic                               tic_write_i,
    input  trk_lane_read_t                     read_i,
    input  logic                               flush_i,
    output logic            [SampleCountW-1:0] sample_count_o,
    output logic            [SampleCountW-1:0] block_count_o,
    output trk_block_t                         block_o,
    output trk_block_open_t                    block_open_o,
    output logic                               word_valid_o,
    output trk_lane_word_t                     word_o
);

  localparam int unsigned LowLanes = (NumLanes < 16) ? NumLanes : 16;
  localparam int unsigned HighLanes = NumLanes - LowLanes;
  localparam int unsigned LowW = LowLanes * SampleW;
  localparam int unsigned HighW = (HighLanes > 0) ? HighLanes * SampleW : 1;

  // The 64 x 64 macro is the smallest SRAM of the kit, so the low lanes of the
  // product build take it with 31 rows unused; other widths are flop arrays.
  localparam int unsigned LowWords = (LowW == 64) ? 64 : VisitClocks;
  localparam int unsigned LowAddrW = $clog2(LowWords);
  localparam int unsigned HighAddrW = $clog2(VisitClocks);
  localparam logic [BufferWordW-1:0] LastWord = BufferWordW'(VisitClocks - 1);

  // Rate, registered: the first strobe after a RATE write is lane 0, which is
  // never the last lane, so the cycle of delay changes nothing
  logic [LaneCountW-1:0] lanes;
  logic [LaneW-1:0] last_lane_q;

  assign lanes = LaneCountW'(rate_lanes(rate_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_lane_q <= '0;
    end else begin
      last_lane_q <= LaneW'(lanes - 1'b1);
    end
  end

  // Block position and counters
  logic [LaneW-1:0] lane_q;
  logic [BufferWordW-1:0] word_q;
  logic bank_q;
  logic [SampleCountW-1:0] sample_count_q;
  logic [SampleCountW-1:0] block_count_q;
  logic [SampleCountW-1:0] first_q;
  logic [TicPeriodW-1:0] tic_count_q;
  logic tic_block_q;
  trk_block_t block_q;
  logic open_q;
  logic counted_q;
  logic [SampleCountW-1:0] sample_index;
  logic block_start;
  logic block_end;

  // The sample counter counts the strobe of the cycle before, off the port's
  // path, so the index of a strobe adds that strobe back in
  assign sample_index = sample_count_q + SampleCountW'(counted_q);

  assign block_start = sample_valid_i && lane_q == '0 && word_q == '0;
  assign block_end = sample_valid_i && lane_q == last_lane_q && word_q == LastWord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q         <= '0;
      word_q         <= '0;
      bank_q         <= 1'b0;
      sample_count_q <= '0;
      counted_q      <= 1'b0;
      block_count_q  <= '0;
      first_q        <= '0;
      open_q         <= 1'b0;
      tic_count_q    <= '0;
      tic_block_q    <= 1'b0;
      block_q        <= '0;
    end else begin
      block_q.valid <= 1'b0;

      counted_q <= sample_valid_i;
      if (counted_q) begin
        sample_count_q <= sample_count_q + 1'b1;
      end

      if (sample_valid_i) begin
        if (block_end) begin
          lane_q <= '0;
          word_q <= '0;
        end else if (lane_q == last_lane_q) begin
          lane_q <= '0;
          word_q <= word_q + 1'b1;
        end else begin
          lane_q <= lane_q + 1'b1;
        end
      end

      // TIC blocks
      if (block_start) begin
        first_q     <= sample_index;
        open_q      <= 1'b1;
        tic_block_q <= 1'b0;
        if (tic_period_i != '0) begin
          if (tic_count_q + 1'b1 == tic_period_i) begin
            tic_count_q <= '0;
            tic_block_q <= 1'b1;
          end else begin
            tic_count_q <= tic_count_q + 1'b1;
          end
        end
      end

      // Boundary. The block count follows one cycle later, off the strobe path.
      if (block_q.valid) begin
        block_count_q <= block_count_q + 1'b1;
      end
      if (block_end) begin
        open_q  <= 1'b0;
        bank_q  <= ~bank_q;
        block_q <= '{valid: 1'b1, first_sample: first_q, tic: tic_block_q, bank: bank_q};
      end

      // A strobe in the cycle of the write still counts under the old setting
      if (rate_write_i) begin
        lane_q <= '0;
        word_q <= '0;
        open_q <= 1'b0;
      end
      if (rate_write_i || tic_write_i) begin
        tic_count_q <= '0;
      end
    end
  end

  assign sample_count_o = sample_index;
  assign block_count_o  = block_count_q;
  assign block_o        = block_q;
  assign block_open_o   = '{valid: open_q, first_sample: first_q};

  // Sample buffer writes, one sample under its lane's bit mask. The write
  // goes a cycle after the strobe, to keep the port off the buffer's fan-out.
  logic write_q;
  logic write_bank_q;
  logic [BufferWordW-1:0] write_word_q;
  logic [LaneW-1:0] write_lane_q;
  logic [SampleW-1:0] write_sample_q;
  logic [NumLanes-1:0][SampleW-1:0] write_data;
  logic [NumLanes-1:0][SampleW-1:0] write_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= sample_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      write_bank_q   <= bank_q;
      write_word_q   <= word_q;
      write_lane_q   <= lane_q;
      write_sample_q <= sample_i;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      write_data[lane] = write_sample_q;
      write_mask[lane] = (LaneW'(lane) == write_lane_q) ? '1 : '0;
    end
  end

  // Reads. In a cut clock the word in flight is read again and the output
  // word is held, because the RAM wrappers do not promise to hold read data.
  trk_lane_read_t stage_q;
  logic read_valid_q;
  logic read_valid;
  logic read_bank;
  logic [BufferWordW-1:0] read_word;

  assign read_valid = flush_i ? stage_q.valid : read_i.valid;
  assign read_bank  = flush_i ? stage_q.bank : read_i.bank;
  assign read_word  = flush_i ? stage_q.word : read_i.word;

  logic [1:0][NumLanes-1:0][SampleW-1:0] bank_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write;
    logic access;
    logic [BufferWordW-1:0] address;

    // A write meets a read of its bank only after an overrun, and wins
    assign write   = write_q && write_bank_q == 1'(bank);
    assign access  = write || (read_valid && read_bank == 1'(bank));
    assign address = write ? write_word_q : read_word;

    mrj_ram_sp_mask #(
        .Words(LowWords),
        .Width(LowW)
    ) u_low (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (access),
        .we_i   (write),
        .addr_i (LowAddrW'(address)),
        .wdata_i(write_data[LowLanes-1:0]),
        .bmask_i(write_mask[LowLanes-1:0]),
        .rdata_o(bank_data[bank][LowLanes-1:0])
    );

    if (HighLanes > 0) begin : g_high
      mrj_ram_sp_mask #(
          .Words(VisitClocks),
          .Width(HighW)
      ) u_high (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (access),
          .we_i   (write),
          .addr_i (HighAddrW'(address)),
          .wdata_i(write_data[NumLanes-1:LowLanes]),
          .bmask_i(write_mask[NumLanes-1:LowLanes]),
          .rdata_o(bank_data[bank][NumLanes-1:LowLanes])
      );
    end
  end

  // Lane word, lanes from P on cleared
  logic [NumLanes-1:0][SampleW-1:0] lane_mask;
  trk_lane_word_t lane_word_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_mask[lane] = (LaneCountW'(lane) < lanes) ? '1 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      read_valid_q <= 1'b0;
    end else if (!flush_i) begin
      stage_q      <= read_i;
      read_valid_q <= stage_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_i && stage_q.valid) begin
      lane_word_q.first   <= stage_q.first;
      lane_word_q.last    <= stage_q.last;
      lane_word_q.samples <= bank_data[stage_q.bank] & lane_mask;
    end
  end

  assign word_valid_o = read_valid_q && !flush_i;
  assign word_o       = lane_word_q;

  // Assertions
  `MRJ_ASSERT_KNOWN(SampleValidKnown, sample_valid_i)
  `MRJ_ASSERT_KNOWN(ReadValidKnown, read_i.valid)
  `MRJ_ASSERT_KNOWN(FlushKnown, flush_i)
  `MRJ_ASSERT(SampleKnown, sample_valid_i |-> !$isunknown(sample_i))
  // RATE resets to 20.46 Msps, which a build with fewer lanes does not take,
  // so the rate is checked only when samples arrive
  `MRJ_ASSERT(RateSupported, sample_valid_i |-> 32'(rate_lanes(rate_i)) <= NumLanes)
  `MRJ_ASSERT(ReadWordInBlock, read_i.valid |-> read_i.word <= LastWord)
  `MRJ_ASSERT(FlushHoldsWord, flush_i |=> $stable(lane_word_q))

`ifdef MRJ_ASSERTIONS_ON
`ifndef MRJ_TRK_FAST_STROBES
  // Strobes at least R cycles apart, and no read of the bank that is filling
  localparam int unsigned GapW = 6;
  logic [GapW-1:0] gap_q;
  logic [GapW-1:0] spacing;

  assign spacing = (rate_i == RATE_20M46) ? GapW'(4) : (rate_i == RATE_4M092) ? GapW'(20) : GapW'(40);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '1;
    end else if (sample_valid_i) begin
      gap_q <= GapW'(1);
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  `MRJ_ASSERT(StrobeSpacing, sample_valid_i |-> gap_q >= spacing)
  `MRJ_ASSERT(BufferOverrun, read_valid |-> read_bank != bank_q)
`endif
`endif

  `MRJ_COVER(TicBlockSeen, block_q.valid && block_q.tic)
  `MRJ_COVER(RateWriteMidBlock, rate_write_i && (lane_q != '0 || word_q != '0))

endmodule
