// Secondary-code RAM, eight slots of 2,048 chips in 32-bit words

`include "mrj_assert.svh"

module mrj_trk_sync_seccode
  import mrj_trk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            code_valid_i,
    output logic                            code_ready_o,
    input  trk_code_access_t                code_i,
    output logic                            code_rvalid_o,
    output logic             [ApbDataW-1:0] code_rdata_o
);

  localparam int unsigned WordAddrW = $clog2(SecCodeWords);
  localparam int unsigned Bytes = ApbDataW / 8;

  logic                ready_q;
  logic                access;
  logic [ApbDataW-1:0] bit_mask;
  logic [ApbDataW-1:0] ram_rdata;
  logic                read_d1_q;
  logic                read_d2_q;
  logic [ApbDataW-1:0] rdata_q;

  // Ready only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign code_ready_o = ready_q;
  assign access = code_valid_i && ready_q;

  for (genvar byte_index = 0; byte_index < Bytes; byte_index++) begin : g_mask
    assign bit_mask[byte_index*8+:8] = {8{code_i.strb[byte_index]}};
  end

  mrj_ram_sp_mask #(
      .Words(SecCodeWords),
      .Width(ApbDataW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (access),
      .we_i   (code_i.write),
      .addr_i (code_i.index[WordAddrW-1:0]),
      .wdata_i(code_i.wdata),
      .bmask_i(bit_mask),
      .rdata_o(ram_rdata)
  );

  // Read data two cycles after the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_d1_q <= 1'b0;
      read_d2_q <= 1'b0;
    end else begin
      read_d1_q <= access && !code_i.write;
      read_d2_q <= read_d1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_d1_q) begin
      rdata_q <= ram_rdata;
    end
  end

  assign code_rvalid_o = read_d2_q;
  assign code_rdata_o  = rdata_q;

  logic unused_access;
  assign unused_access = ^{code_i.space, code_i.index[CodeIndexW-1:WordAddrW]};

  `MRJ_ASSERT_KNOWN(ValidKnown, code_valid_i)
  `MRJ_ASSERT(AccessKnown, code_valid_i |-> !$isunknown({code_i.write, code_i.index}))
  `MRJ_ASSERT_STABLE(AccessStable, code_valid_i, code_ready_o, code_i)
  `MRJ_ASSERT(SecondarySpace, code_valid_i |-> code_i.space == CODE_SPACE_SEC)
  `MRJ_ASSERT(IndexInRange, code_valid_i |-> 32'(code_i.index) < SecCodeWords)
  `MRJ_COVER(ReadBackToBack, read_d1_q && read_d2_q)

endmodule
