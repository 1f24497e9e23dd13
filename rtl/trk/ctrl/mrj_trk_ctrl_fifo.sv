// Data-word FIFO of the tracking control unit
//
// The epoch and bits of every word sit in a single-port RAM, and the oldest
// word is also held in a head register, so DATA_INFO, DATA_EPOCH and DATA_WORD
// answer without wait states. A pop reads the next word in its own cycle and
// the head takes it one cycle later, before the bus can complete its next
// access. The channel and tag of every word are few bits and stay in flops.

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

  // The smallest macro has 64 words, so the upper half of the RAM is not used
  localparam int unsigned RamWords = 64;
  localparam int unsigned RamAddrW = $clog2(RamWords);
  localparam int unsigned RamW = EpochW + DataBits;

  logic [PtrW-1:0] read_q;
  logic [PtrW-1:0] write_q;
  logic [LevelW-1:0] level_q;
  logic full;
  logic pop;
  logic [RamW-1:0] push_data;

  assign full = level_q == LevelW'(DataFifoDepth);
  assign empty_o = level_q == '0;
  assign pop = pop_i && !empty_o;
  assign pushed_o = push_i && (!full || pop);
  assign dropped_o = push_i && full && !pop;
  assign push_data = {data_i.epoch, data_i.bits};

  // Destination of a pushed word
  logic to_head;
  logic to_ram;

  assign to_head = pushed_o && level_q == LevelW'(pop);
  assign to_ram  = pushed_o && !to_head;

  // RAM port, the read of a pop first. A push that meets the read, or that
  // finds a staged word still waiting, goes into the staging register and is
  // written in the next cycle, which never holds a read because pops are two
  // cycles apart.
  logic ram_read;
  logic stage_write;
  logic direct_write;
  logic stage_load;
  logic staged_q;
  logic [PtrW-1:0] staged_index_q;
  logic [RamW-1:0] staged_data_q;
  logic ram_req;
  logic [PtrW-1:0] ram_index;
  logic [RamW-1:0] ram_wdata;
  logic [RamW-1:0] ram_rdata;

  assign ram_read = pop && level_q > LevelW'(1);
  assign stage_write = staged_q && !ram_read;
  assign direct_write = to_ram && !ram_read && !staged_q;
  assign stage_load = to_ram && (ram_read || staged_q);

  assign ram_req = ram_read || stage_write || direct_write;
  assign ram_index = ram_read ? read_q + 1'b1 : stage_write ? staged_index_q : write_q;
  assign ram_wdata = stage_write ? staged_data_q : push_data;

  mrj_ram_sp #(
      .Words(RamWords),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (!ram_read),
      .addr_i (RamAddrW'(ram_index)),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Pointers, level and pending operations
  logic load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= '0;
      write_q  <= '0;
      level_q  <= '0;
      load_q   <= 1'b0;
      staged_q <= 1'b0;
    end else begin
      if (pushed_o) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      level_q  <= level_q + LevelW'(pushed_o) - LevelW'(pop);
      load_q   <= ram_read;
      staged_q <= stage_load || (staged_q && ram_read);
    end
  end

  // Head, staged word, channels and tags
  logic [RamW-1:0] head_q;
  logic [ChannelW-1:0] channels_q[DataFifoDepth];
  logic [RunTagW-1:0] tags_q[DataFifoDepth];

  always_ff @(posedge clk_i) begin
    if (to_head) begin
      head_q <= push_data;
    end else if (load_q) begin
      head_q <= ram_rdata;
    end
    // Every push is copied, which keeps the pop out of the enable path.
    // Only staged_q decides whether the copy is written.
    if (push_i) begin
      staged_index_q <= write_q;
      staged_data_q  <= push_data;
    end
    if (pushed_o) begin
      channels_q[write_q] <= data_i.channel;
      tags_q[write_q]     <= data_i.tag;
    end
  end

  assign level_o = level_q;

  always_comb begin
    head_o = '0;
    if (!empty_o) begin
      head_o = '{
          channel: channels_q[read_q],
          tag: tags_q[read_q],
          epoch: head_q[DataBits+:EpochW],
          bits: head_q[DataBits-1:0]
      };
    end
  end

  `MRJ_ASSERT_KNOWN(PushKnown, push_i)
  `MRJ_ASSERT_KNOWN(PopKnown, pop_i)
  `MRJ_ASSERT(PushDataKnown, push_i |-> !$isunknown(data_i))
  `MRJ_ASSERT(PopNotEmpty, pop_i |-> !empty_o)
  `MRJ_ASSERT(LevelInRange, level_q <= LevelW'(DataFifoDepth))
  `MRJ_ASSERT(LevelMatchesPointers, level_q[PtrW-1:0] == PtrW'(write_q - read_q))
  `MRJ_ASSERT(DropOnlyWhenFull, dropped_o |=> level_q == LevelW'(DataFifoDepth))
  `MRJ_ASSERT(HeadLoadedBeforePop, load_q |-> !pop_i)
  `MRJ_ASSERT(HeadExclusive, !(to_head && load_q))
  // Sync pushes at most every other cycle, and the staging register relies on it
  `MRJ_ASSERT(StageNeverOverrun, !(staged_q && ram_read && to_ram))
  `MRJ_ASSERT(ReadNotStaged, ram_read && staged_q |-> staged_index_q != read_q + 1'b1)
  `MRJ_ASSERT(HeadKnown, !empty_o && !load_q |-> !$isunknown(head_o))
  `MRJ_COVER(PushAndPop, pushed_o && pop)
  `MRJ_COVER(DropWhenFull, dropped_o)
  `MRJ_COVER(PushAndPopWhenFull, push_i && pop && full)
  `MRJ_COVER(PushMeetsRead, to_ram && ram_read)
  `MRJ_COVER(PushToHead, to_head && pop)

endmodule
