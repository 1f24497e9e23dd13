// Memory-code RAM and the APB accesses to the code spaces
//
// The 16 memory-code slots sit in one RAM of 64-bit rows, two APB words a
// row. Nothing else reads the RAM yet, so every access is taken at once and
// read data returns two cycles later. Residue reads return 0 until the table
// builders exist.

`include "mrj_assert.svh"

module mrj_trk_codegen_memory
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

  localparam int unsigned RowW = 2 * ApbDataW;
  localparam int unsigned Rows = MemSlots * MemCodeChips / RowW;
  localparam int unsigned RowAddrW = $clog2(Rows);
  localparam int unsigned ByteW = 8;
  localparam int unsigned WordBytes = ApbDataW / ByteW;

  `MRJ_STATIC_ASSERT(IndexCoversSlots, CodeIndexW == RowAddrW + 1)

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign code_ready_o = run_q;

  // Access to the RAM
  logic take;
  logic mem_access;
  logic [RowW-1:0] row_mask;
  logic [ApbDataW-1:0] word_mask;

  assign take       = code_valid_i && code_ready_o;
  assign mem_access = take && code_i.space == CODE_SPACE_MEM;

  for (genvar byte_index = 0; byte_index < WordBytes; byte_index++) begin : g_mask
    assign word_mask[byte_index*ByteW+:ByteW] = {ByteW{code_i.strb[byte_index]}};
  end

  assign row_mask = code_i.index[0] ? {word_mask, ApbDataW'(0)} : {ApbDataW'(0), word_mask};

  logic [RowW-1:0] ram_rdata;

  mrj_ram_sp_mask #(
      .Words(Rows),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mem_access),
      .we_i   (code_i.write),
      .addr_i (code_i.index[CodeIndexW-1:1]),
      .wdata_i({2{code_i.wdata}}),
      .bmask_i(row_mask),
      .rdata_o(ram_rdata)
  );

  // Read return
  logic read_q;
  logic read_mem_q;
  logic read_high_q;
  logic rvalid_q;
  logic zero_q;
  logic high_q;
  logic [RowW-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      read_q   <= take && !code_i.write;
      rvalid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      read_mem_q  <= code_i.space == CODE_SPACE_MEM;
      read_high_q <= code_i.index[0];
    end
    if (read_q) begin
      zero_q <= !read_mem_q;
      high_q <= read_high_q;
      if (read_mem_q) begin
        row_q <= ram_rdata;
      end
    end
  end

  assign code_rvalid_o = rvalid_q;
  assign code_rdata_o  = zero_q ? '0 : (high_q ? row_q[RowW-1:ApbDataW] : row_q[ApbDataW-1:0]);

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, {code_valid_i, code_ready_o, code_rvalid_o})
  `MRJ_ASSERT_KNOWN(AccessKnown, code_valid_i ? code_i : '0)
  // No check that read data is known: the RAM is not reset, and a word never
  // written whole reads back unknown
  `MRJ_ASSERT(NotSecondary, code_valid_i |-> code_i.space != CODE_SPACE_SEC)
  `MRJ_ASSERT(ResidueReadOnly, code_valid_i && code_i.space == CODE_SPACE_RESIDUE |-> !code_i.write)
  `MRJ_COVER(MemoryRead, take && !code_i.write && code_i.space == CODE_SPACE_MEM)
  `MRJ_COVER(MemoryWrite, take && code_i.write && code_i.space == CODE_SPACE_MEM)
  `MRJ_COVER(ResidueRead, take && code_i.space == CODE_SPACE_RESIDUE)

endmodule
