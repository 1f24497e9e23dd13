// Behavioural models of the SRAM macros that the synthesized netlist instantiates

// Single-port array with bit mask, contents unknown at start. An access with an
// unknown enable or address makes the read data unknown, and a write that may have
// happened makes the words it may have touched unknown.
module mrj_sram_model #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 16,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             men_i,
    input  logic             wen_i,
    input  logic             ren_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] din_i,
    input  logic [Width-1:0] bm_i,
    input  logic             dly_i,
    input  logic             bist_en_i,
    output logic [Width-1:0] dout_o
);

  logic [Width-1:0] mem_q  [Words];
  logic [Width-1:0] dout_q;
  logic [Width-1:0] merged;

  assign merged = (mem_q[addr_i] & ~bm_i) | (din_i & bm_i);
  assign dout_o = dout_q;

  always @(posedge clk_i) begin
    if (dly_i !== 1'b1 || bist_en_i !== 1'b0) begin
      $error("%m: A_DLY must be tied to 1 and A_BIST_EN to 0");
    end

    if (men_i === 1'b0 || (wen_i === 1'b0 && ren_i === 1'b0)) begin
      dout_q <= dout_q;
    end else if ($isunknown({men_i, wen_i, ren_i}) || $isunknown(addr_i)) begin
      dout_q <= 'x;
      if (wen_i !== 1'b0 && $isunknown(addr_i)) begin
        for (int word = 0; word < Words; word++) begin
          mem_q[word] <= 'x;
        end
      end else if (wen_i !== 1'b0) begin
        mem_q[addr_i] <= 'x;
      end
    end else if (wen_i === 1'b1) begin
      mem_q[addr_i] <= merged;
      // Write-through, as the macro does when both enables are set
      if (ren_i === 1'b1) begin
        dout_q <= merged;
      end
    end else begin
      dout_q <= mem_q[addr_i];
    end
  end

endmodule

// Macro without bit mask or test port
module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);

  mrj_sram_model #(
      .Words(8192),
      .Width(32)
  ) u_array (
      .clk_i    (A_CLK),
      .men_i    (A_MEN),
      .wen_i    (A_WEN),
      .ren_i    (A_REN),
      .addr_i   (A_ADDR),
      .din_i    (A_DIN),
      .bm_i     ('1),
      .dly_i    (A_DLY),
      .bist_en_i(1'b0),
      .dout_o   (A_DOUT)
  );

endmodule

// Macros with bit mask and test port, one module a shape
`define MRJ_SRAM_BM_BIST(NAME, WORDS, WIDTH) \
  module NAME ( \
      input  logic                     A_CLK, \
      input  logic                     A_MEN, \
      input  logic                     A_WEN, \
      input  logic                     A_REN, \
      input  logic [$clog2(WORDS)-1:0] A_ADDR, \
      input  logic [        WIDTH-1:0] A_DIN, \
      input  logic [        WIDTH-1:0] A_BM, \
      input  logic                     A_DLY, \
      output logic [        WIDTH-1:0] A_DOUT, \
      input  logic                     A_BIST_CLK, \
      input  logic                     A_BIST_EN, \
      input  logic                     A_BIST_MEN, \
      input  logic                     A_BIST_WEN, \
      input  logic                     A_BIST_REN, \
      input  logic [$clog2(WORDS)-1:0] A_BIST_ADDR, \
      input  logic [        WIDTH-1:0] A_BIST_DIN, \
      input  logic [        WIDTH-1:0] A_BIST_BM \
  ); \
    mrj_sram_model #( \
        .Words(WORDS), \
        .Width(WIDTH) \
    ) u_array ( \
        .clk_i    (A_CLK), \
        .men_i    (A_MEN), \
        .wen_i    (A_WEN), \
        .ren_i    (A_REN), \
        .addr_i   (A_ADDR), \
        .din_i    (A_DIN), \
        .bm_i     (A_BM), \
        .dly_i    (A_DLY), \
        .bist_en_i(A_BIST_EN), \
        .dout_o   (A_DOUT) \
    ); \
  endmodule

`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist, 256, 16)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 32)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64)
`MRJ_SRAM_BM_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 16)

`undef MRJ_SRAM_BM_BIST
