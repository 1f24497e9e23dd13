// Eight coherent banks. Each bank stores two 16-bit entries a word behind the
// masked wrapper, so a dump writes one half and a read returns both.

`include "mrj_assert.svh"

module mrj_corr_banks
  import mrj_pkg::*;
#(
    localparam int unsigned EntryW     = 2 * CohW,
    localparam int unsigned BankWordW  = 2 * EntryW,
    localparam int unsigned BankWords  = BankDepth / 2,
    localparam int unsigned BankWordAW = BankAddrW - 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 wr_en_i,
    input  logic [  NumBanks-1:0][BankAddrW-1:0] wr_addr_i,
    input  logic [  NumBanks-1:0][   EntryW-1:0] wr_data_i,
    input  logic                                 rd_en_i,
    input  logic [BankWordAW-1:0]                rd_word_i,
    output logic [  NumBanks-1:0][BankWordW-1:0] rd_data_o
);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [BankWordAW-1:0] addr;
    logic [ BankWordW-1:0] mask;

    assign addr = wr_en_i ? wr_addr_i[bank][BankAddrW-1:1] : rd_word_i;
    assign mask = wr_addr_i[bank][0] ? {{EntryW{1'b1}}, {EntryW{1'b0}}}
                                     : {{EntryW{1'b0}}, {EntryW{1'b1}}};

    mrj_ram_sp_mask #(
        .Words(BankWords),
        .Width(BankWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (wr_en_i || rd_en_i),
        .we_i   (wr_en_i),
        .addr_i (addr),
        .wdata_i({wr_data_i[bank], wr_data_i[bank]}),
        .bmask_i(mask),
        .rdata_o(rd_data_o[bank])
    );
  end

  `MRJ_ASSERT(OneAccess, !(wr_en_i && rd_en_i))

endmodule
