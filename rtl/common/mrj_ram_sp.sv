// Single-port RAM without bit mask, one access a cycle, read data one cycle later.
// Read data is the macro's output pin: register it before any logic.

`include "mrj_assert.svh"

module mrj_ram_sp #(
  parameter int unsigned Words = 8192,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Words)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef MRJ_IHP_MACROS
  if (Words == 8192 && Width == 32) begin : g_8192x32
    RM_IHPSG13_1P_8192x32_c4 u_macro (
      .A_CLK (clk_i),
      .A_MEN (req_i),
      .A_WEN (req_i & we_i),
      .A_REN (req_i & ~we_i),
      .A_ADDR(addr_i),
      .A_DIN (wdata_i),
      .A_DLY (1'b1),
      .A_DOUT(rdata_o)
    );
  end else begin : g_masked
`else
  if (1'b1) begin : g_masked
`endif
    mrj_ram_sp_mask #(
      .Words(Words),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .bmask_i({Width{1'b1}}),
      .rdata_o(rdata_o)
    );
  end

  `MRJ_ASSERT_KNOWN(ReqKnown, req_i)
  `MRJ_ASSERT(RequestKnown, req_i |-> !$isunknown({we_i, addr_i}))
  `MRJ_ASSERT(WriteDataKnown, req_i && we_i |-> !$isunknown(wdata_i))
  `MRJ_ASSERT(AddrInRange, req_i |-> 32'(addr_i) < Words)

endmodule
