// Seek order of the code generator
//
// Channels wait here for their seek in the order of their starts. A channel
// sits in the queue at most once, so NumChannels entries always suffice. The
// head's channel number comes out of the queue RAM the cycle after a pop.

`include "mrj_assert.svh"

module mrj_trk_codegen_order
  import mrj_trk_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                push_i,
    input  logic [ChannelW-1:0] push_channel_i,
    input  logic                pop_i,
    output logic [ChannelW-1:0] head_o,
    output logic                empty_o,
    output logic                full_o
);

  localparam int unsigned CountW = ChannelW + 1;
  localparam logic [ChannelW-1:0] LastEntry = ChannelW'(NumChannels - 1);

  logic [ChannelW-1:0] write_q, read_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= write_q == LastEntry ? '0 : write_q + 1'b1;
        count_q <= count_q + 1'b1;
      end
      if (pop_i) begin
        read_q  <= read_q == LastEntry ? '0 : read_q + 1'b1;
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign empty_o = count_q == '0;
  assign full_o  = count_q == CountW'(NumChannels);

  // Queue RAM, one access a cycle
  mrj_ram_sp #(
      .Words(NumChannels),
      .Width(ChannelW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (push_i || pop_i),
      .we_i   (push_i),
      .addr_i (push_i ? write_q : read_q),
      .wdata_i(push_channel_i),
      .rdata_o(head_o)
  );

  // Assertions
  `MRJ_ASSERT_KNOWN(ControlKnown, {push_i, pop_i})
  `MRJ_ASSERT(PushNotWithPop, !(push_i && pop_i))
  `MRJ_ASSERT(NoOverflow, push_i |-> !full_o)
  `MRJ_ASSERT(NoUnderflow, pop_i |-> !empty_o)
  `MRJ_COVER(QueueFull, full_o)

endmodule
