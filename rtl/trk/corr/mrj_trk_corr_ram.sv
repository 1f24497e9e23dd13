// Channel RAM of the correlator, one word a channel in 64-bit columns

`include "mrj_assert.svh"

module mrj_trk_corr_ram
  import mrj_trk_pkg::*;
#(
    parameter int unsigned Width = 64
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [ChannelW-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  localparam int unsigned ColumnW = 64;
  localparam int unsigned Columns = (Width + ColumnW - 1) / ColumnW;
  localparam int unsigned PaddedW = Columns * ColumnW;
  localparam int unsigned Words = 2 ** ChannelW;

  // Columns of 64 bits fit the 64-word macro of the PDK
  logic [PaddedW-1:0] wdata;
  logic [PaddedW-1:0] rdata;

  assign wdata = PaddedW'(wdata_i);

  for (genvar column = 0; column < Columns; column++) begin : g_column
    mrj_ram_sp #(
        .Words(Words),
        .Width(ColumnW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata[column*ColumnW+:ColumnW]),
        .rdata_o(rdata[column*ColumnW+:ColumnW])
    );
  end

  assign rdata_o = rdata[Width-1:0];

  if (PaddedW > Width) begin : g_unused
    logic unused_rdata;
    assign unused_rdata = ^rdata[PaddedW-1:Width];
  end

  `MRJ_ASSERT_KNOWN(ReqKnown, req_i)

endmodule
