// Data-word FIFO of the tracking control unit

`include "mrj_assert.svh"

module mrj_trk_ctrl_fifo
  import mrj_trk_pkg::*;
#(
    localparam int unsigned PtrW   = $clog2(DataFifoDepth),
    localparam int unsigned LevelW = PtrW + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        push_i,
    input  trk_data_word_t              data_i,
    input  logic                        pop_i,
    output logic                        pushed_o,
    output logic                        dropped_o,
    output logic                        empty_o,
    output logic           [LevelW-1:0] level_o,
    output trk_data_word_t              head_o
);

  // The words are flops because DATA_INFO, DATA_EPOCH and DATA_WORD answer
  // without wait states, which a RAM read cannot do after a pop
  trk_data_word_t entries_q[DataFifoDepth];
  logic [PtrW-1:0] read_q;
  logic [PtrW-1:0] write_q;
  logic [LevelW-1:0] level_q;
  logic full;
  logic pop;

  assign full = level_q == LevelW'(DataFifoDepth);
  assign empty_o = level_q == '0;
  assign pop = pop_i && !empty_o;
  assign pushed_o = push_i && (!full || pop);
  assign dropped_o = push_i && full && !pop;

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      level_q <= '0;
    end else begin
      if (pushed_o) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      level_q <= level_q + LevelW'(pushed_o) - LevelW'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (pushed_o) begin
      entries_q[write_q] <= data_i;
    end
  end

  assign level_o = level_q;
  assign head_o  = empty_o ? '0 : entries_q[read_q];

  `MRJ_ASSERT_KNOWN(PushKnown, push_i)
  `MRJ_ASSERT_KNOWN(PopKnown, pop_i)
  `MRJ_ASSERT(PushDataKnown, push_i |-> !$isunknown(data_i))
  `MRJ_ASSERT(PopNotEmpty, pop_i |-> !empty_o)
  `MRJ_ASSERT(LevelInRange, level_q <= LevelW'(DataFifoDepth))
  `MRJ_ASSERT(LevelMatchesPointers, level_q[PtrW-1:0] == PtrW'(write_q - read_q))
  `MRJ_ASSERT(DropOnlyWhenFull, dropped_o |=> level_q == LevelW'(DataFifoDepth))
  `MRJ_COVER(PushAndPop, pushed_o && pop)
  `MRJ_COVER(DropWhenFull, dropped_o)
  `MRJ_COVER(PushAndPopWhenFull, push_i && pop && full)

endmodule
