// Single-port RAM with bit mask, one access a cycle, read data one cycle later.
// Read data is the macro's output pin: register it before any logic, because the
// slow-corner clock-to-output of the larger macros uses most of the cycle.

`include "mrj_assert.svh"

module mrj_ram_sp_mask #(
  parameter int unsigned Words = 256,
  parameter int unsigned Width = 16,
  localparam int unsigned AddrW = $clog2(Words)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [Width-1:0] bmask_i,
  output logic [Width-1:0] rdata_o
);

`ifdef MRJ_IHP_MACROS
  `define MRJ_BM_MACRO(NAME) \
    NAME u_macro ( \
      .A_CLK      (clk_i), \
      .A_MEN      (req_i), \
      .A_WEN      (req_i & we_i), \
      .A_REN      (req_i & ~we_i), \
      .A_ADDR     (addr_i), \
      .A_DIN      (wdata_i), \
      .A_BM       (bmask_i), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata_o), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
    );

  if (Words == 1024 && Width == 16) begin : g_1024x16
    `MRJ_BM_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (Words == 1024 && Width == 32) begin : g_1024x32
    `MRJ_BM_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (Words == 1024 && Width == 64) begin : g_1024x64
    `MRJ_BM_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Words == 2048 && Width == 64) begin : g_2048x64
    `MRJ_BM_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (Words == 256 && Width == 16) begin : g_256x16
    `MRJ_BM_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (Words == 256 && Width == 32) begin : g_256x32
    `MRJ_BM_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (Words == 256 && Width == 64) begin : g_256x64
    `MRJ_BM_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (Words == 512 && Width == 16) begin : g_512x16
    `MRJ_BM_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (Words == 512 && Width == 32) begin : g_512x32
    `MRJ_BM_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (Words == 4096 && Width == 16) begin : g_4096x16
    `MRJ_BM_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else if (Words == 64 && Width == 64) begin : g_64x64
    `MRJ_BM_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else begin : g_flops
`else
  if (1'b1) begin : g_flops
`endif
    // Behavioural array, also the simulation model of every macro shape
    logic [Width-1:0] mem_q [Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= (mem_q[addr_i] & ~bmask_i) | (wdata_i & bmask_i);
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

`ifdef MRJ_IHP_MACROS
    `MRJ_STATIC_ASSERT(FlopArrayTooLarge, Words * Width <= 4096)
`endif
  end

  // Only the assertions read the reset
  logic unused_reset;
  assign unused_reset = rst_ni;

  `MRJ_ASSERT_KNOWN(ReqKnown, req_i)
  `MRJ_ASSERT(RequestKnown, req_i |-> !$isunknown({we_i, addr_i}))
  `MRJ_ASSERT(WriteDataKnown, req_i && we_i |-> !$isunknown({bmask_i, wdata_i & bmask_i}))
  `MRJ_ASSERT(AddrInRange, req_i |-> 32'(addr_i) < Words)

endmodule
