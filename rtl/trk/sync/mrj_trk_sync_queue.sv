// Epoch queue, the channels whose record waits in the record RAM

`include "mrj_assert.svh"

module mrj_trk_sync_queue
  import mrj_trk_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                push_i,
    input  logic [ChannelW-1:0] push_channel_i,
    input  logic                pop_i,
    output logic                valid_o,
    output logic [ChannelW-1:0] channel_o
);

  localparam int unsigned Depth = NumChannels;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  logic [Depth-1:0][ChannelW-1:0] entries_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= (tail_q == LastPtr) ? '0 : tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= (head_q == LastPtr) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[tail_q] <= push_channel_i;
    end
  end

  assign valid_o   = (count_q != '0);
  assign channel_o = entries_q[head_q];

  `MRJ_ASSERT_KNOWN(PushKnown, push_i)
  `MRJ_ASSERT_KNOWN(PopKnown, pop_i)
  `MRJ_ASSERT(NoOverflow, push_i |-> count_q < CountW'(Depth) || pop_i)
  `MRJ_ASSERT(NoUnderflow, pop_i |-> valid_o)
  `MRJ_ASSERT(HeadKnown, valid_o |-> !$isunknown(channel_o))
  `MRJ_COVER(QueueFull, count_q == CountW'(Depth))

endmodule
