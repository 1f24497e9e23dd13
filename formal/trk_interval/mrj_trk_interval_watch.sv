// Interval tag checks of every channel, or of one held channel in a proof

module mrj_trk_interval_watch
  import mrj_trk_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           start_valid_i,
    input logic                           start_ready_i,
    input trk_chan_start_t                start_i,
    input logic                           interval_valid_i,
    input logic                           interval_ready_i,
    input trk_interval_t                  interval_i,
    input logic                           core_start_i,
    input logic                           write_back_i,
    input logic            [ChannelW-1:0] write_channel_i
);

`ifdef FORMAL
  // The proof watches one channel, chosen by the solver and held, so the
  // register has no reset and no initial value
  localparam int unsigned Watched = 1;
  logic [ChannelW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end
`else
  localparam int unsigned Watched = NumChannels;
`endif

  for (genvar index = 0; index < Watched; index++) begin : g_watch
    logic [ChannelW-1:0] watch;

`ifdef FORMAL
    assign watch = watch_q;
`else
    assign watch = ChannelW'(index);
`endif

    mrj_trk_interval_checks u_checks (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .watch_i         (watch),
        .start_valid_i   (start_valid_i),
        .start_ready_i   (start_ready_i),
        .start_i         (start_i),
        .interval_valid_i(interval_valid_i),
        .interval_ready_i(interval_ready_i),
        .interval_i      (interval_i),
        .core_start_i    (core_start_i),
        .write_back_i    (write_back_i),
        .write_channel_i (write_channel_i)
    );
  end

endmodule
