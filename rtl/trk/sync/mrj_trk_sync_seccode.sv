// Secondary-code RAM, eight slots of 2,048 chips in 32-bit words

`include "mrj_assert.svh"

module mrj_trk_sync_seccode
  import mrj_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                code_valid_i,
    output logic                                code_ready_o,
    input  trk_code_access_t                    code_i,
    output logic                                code_rvalid_o,
    output logic             [    ApbDataW-1:0] code_rdata_o,
    input  logic                                chip_req_i,
    input  logic             [SecWordAddrW-1:0] chip_addr_i,
    input  logic                                match_req_i,
    input  logic             [SecWordAddrW-1:0] match_addr_i,
    output logic                                match_gnt_o,
    output logic             [    ApbDataW-1:0] rdata_o
);

  localparam int unsigned Bytes = ApbDataW / 8;

  logic                    ready_q;
  logic                    access;
  logic                    ram_req;
  logic                    ram_we;
  logic [SecWordAddrW-1:0] ram_addr;
  logic [    ApbDataW-1:0] bit_mask;
  logic [    ApbDataW-1:0] ram_rdata;
  logic                    read_d1_q;
  logic                    read_d2_q;
  logic [    ApbDataW-1:0] rdata_q;

  // Ready only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Record path first, then the matcher, and the APB takes a free cycle
  assign match_gnt_o = match_req_i && !chip_req_i;
  assign code_ready_o = ready_q && !chip_req_i && !match_req_i;
  assign access = code_valid_i && code_ready_o;

  always_comb begin
    ram_req  = access;
    ram_we   = access && code_i.write;
    ram_addr = code_i.index[SecWordAddrW-1:0];
    if (chip_req_i) begin
      ram_req  = 1'b1;
      ram_we   = 1'b0;
      ram_addr = chip_addr_i;
    end else if (match_req_i) begin
      ram_req  = 1'b1;
      ram_we   = 1'b0;
      ram_addr = match_addr_i;
    end
  end

  for (genvar byte_index = 0; byte_index < Bytes; byte_index++) begin : g_mask
    assign bit_mask[byte_index*8+:8] = {8{code_i.strb[byte_index]}};
  end

  mrj_ram_sp_mask #(
      .Words(SecCodeWords),
      .Width(ApbDataW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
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
  assign rdata_o       = ram_rdata;

  logic unused_access;
  assign unused_access = ^{code_i.space, code_i.index[CodeIndexW-1:SecWordAddrW]};

  `MRJ_ASSERT_KNOWN(ValidKnown, code_valid_i)
  `MRJ_ASSERT(AccessKnown, code_valid_i |-> !$isunknown({code_i.write, code_i.index}))
  `MRJ_ASSERT_STABLE(AccessStable, code_valid_i, code_ready_o, code_i)
  `MRJ_ASSERT(SecondarySpace, code_valid_i |-> code_i.space == CODE_SPACE_SEC)
  `MRJ_ASSERT(IndexInRange, code_valid_i |-> 32'(code_i.index) < SecCodeWords)
  `MRJ_ASSERT_KNOWN(ChipReqKnown, chip_req_i)
  `MRJ_ASSERT_KNOWN(MatchReqKnown, match_req_i)
  `MRJ_ASSERT(ChipAddrKnown, chip_req_i |-> !$isunknown(chip_addr_i))
  `MRJ_ASSERT(MatchAddrKnown, match_req_i |-> !$isunknown(match_addr_i))
  `MRJ_COVER(ReadBackToBack, read_d1_q && read_d2_q)
  `MRJ_COVER(ApbWaitsForMatcher, code_valid_i && match_req_i && !chip_req_i)

endmodule
