// Channel RAM of one word a channel, built from 64-bit single-port banks that fit
// the 64-word macro of the PDK

`include "mrj_assert.svh"

module mrj_trk_ram_wide #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned BankW = 64;
  localparam int unsigned Banks = (Width + BankW - 1) / BankW;
  localparam int unsigned PaddedW = Banks * BankW;

  logic [PaddedW-1:0] wdata;
  logic [PaddedW-1:0] rdata;

  assign wdata = PaddedW'(wdata_i);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    mrj_ram_sp #(
        .Words(Words),
        .Width(BankW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata[bank*BankW+:BankW]),
        .rdata_o(rdata[bank*BankW+:BankW])
    );
  end

  assign rdata_o = rdata[Width-1:0];

  if (PaddedW > Width) begin : g_spare
    logic unused_spare;
    assign unused_spare = ^rdata[PaddedW-1:Width];
  end

  `MRJ_ASSERT_KNOWN(ReqKnown, req_i)

endmodule
