// Memory code in one 256 x 16 RAM, read by the code stream and by the window

`include "mrj_assert.svh"

module mrj_codegen_memcode
  import mrj_pkg::*;
#(
    localparam int unsigned Words = MemCodeChips / 16,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             stream_req_i,
    input  logic [AddrW-1:0] stream_addr_i,
    output logic             stream_gnt_o,
    input  logic             window_req_i,
    input  logic             window_write_i,
    input  logic [AddrW-1:0] window_addr_i,
    input  logic [     15:0] window_wdata_i,
    output logic             window_gnt_o,
    output logic [     15:0] rdata_o
);

  localparam int unsigned WordBits = 16;

  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [WordBits-1:0] ram_rdata;
  logic read_pending_q;
  logic [WordBits-1:0] rdata_q;

  // Code stream before the window
  assign stream_gnt_o = stream_req_i;
  assign window_gnt_o = window_req_i && !stream_req_i;
  assign ram_req      = stream_req_i || window_req_i;
  assign ram_we       = window_gnt_o && window_write_i;
  assign ram_addr     = stream_req_i ? stream_addr_i : window_addr_i;

  mrj_ram_sp_mask #(
      .Words(Words),
      .Width(WordBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(window_wdata_i),
      .bmask_i('1),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_req && !ram_we;
    end
  end

  // Macro output straight into a register
  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      rdata_q <= ram_rdata;
    end
  end

  assign rdata_o = rdata_q;

  `MRJ_ASSERT(OneGrant, !(stream_gnt_o && window_gnt_o))
  `MRJ_ASSERT_KNOWN(WindowReqKnown, window_req_i)

endmodule
