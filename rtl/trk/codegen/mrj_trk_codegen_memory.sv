// Memory-code RAM, shared by the chip streams and APB
//
// The 16 memory-code slots sit in one RAM of 64-bit rows, two APB words a
// row. A stream read takes the RAM first and gets its 16 chips two cycles
// later. An APB access is held in a register until a cycle without a stream
// read, and its read data returns two cycles after that.

`include "mrj_assert.svh"

module mrj_trk_codegen_memory
  import mrj_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                stream_req_i,
    input  logic             [ StreamAddrW-1:0] stream_addr_i,
    output logic                                stream_gnt_o,
    output logic             [ResidueWordW-1:0] stream_rdata_o,
    input  logic                                code_valid_i,
    output logic                                code_ready_o,
    input  trk_code_access_t                    code_i,
    output logic                                code_rvalid_o,
    output logic             [    ApbDataW-1:0] code_rdata_o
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

  // APB access held until the RAM is free. The ready then comes from a
  // register and not from this cycle's stream reads, which arrive late.
  logic held_q;
  logic take;
  logic apb_access;
  trk_code_access_t access_q;

  assign code_ready_o = run_q && !held_q;
  assign take         = code_valid_i && code_ready_o;
  assign apb_access   = held_q && !stream_req_i;
  assign stream_gnt_o = stream_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (take) begin
      held_q <= 1'b1;
    end else if (apb_access) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      access_q <= code_i;
    end
  end

  // Access to the RAM
  logic [RowW-1:0] row_mask;
  logic [ApbDataW-1:0] word_mask;

  for (genvar byte_index = 0; byte_index < WordBytes; byte_index++) begin : g_mask
    assign word_mask[byte_index*ByteW+:ByteW] = {ByteW{access_q.strb[byte_index]}};
  end

  assign row_mask = access_q.index[0] ? {word_mask, ApbDataW'(0)} : {ApbDataW'(0), word_mask};

  logic [RowW-1:0] ram_rdata;

  mrj_ram_sp_mask #(
      .Words(Rows),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (apb_access || stream_req_i),
      .we_i   (!stream_req_i && access_q.write),
      .addr_i (stream_req_i ? stream_addr_i[StreamAddrW-1:2] : access_q.index[CodeIndexW-1:1]),
      .wdata_i({2{access_q.wdata}}),
      .bmask_i(row_mask),
      .rdata_o(ram_rdata)
  );

  // Read return
  localparam int unsigned Quarters = RowW / ResidueWordW;
  localparam int unsigned QuarterW = $clog2(Quarters);

  logic read_q;
  logic stream_read_q;
  logic read_high_q;
  logic rvalid_q;
  logic high_q;
  logic [QuarterW-1:0] quarter_q;
  logic [QuarterW-1:0] stream_quarter_q;
  logic [RowW-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      stream_read_q <= 1'b0;
      rvalid_q      <= 1'b0;
    end else begin
      read_q        <= apb_access && !access_q.write;
      stream_read_q <= stream_req_i;
      rvalid_q      <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_access) begin
      read_high_q <= access_q.index[0];
    end
    if (stream_req_i) begin
      quarter_q <= stream_addr_i[QuarterW-1:0];
    end
    if (read_q) begin
      high_q <= read_high_q;
    end
    if (stream_read_q) begin
      stream_quarter_q <= quarter_q;
    end
    if (read_q || stream_read_q) begin
      row_q <= ram_rdata;
    end
  end

  assign code_rvalid_o  = rvalid_q;
  assign code_rdata_o   = high_q ? row_q[RowW-1:ApbDataW] : row_q[ApbDataW-1:0];
  assign stream_rdata_o = row_q[stream_quarter_q*ResidueWordW+:ResidueWordW];

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, {code_valid_i, code_ready_o, code_rvalid_o})
  `MRJ_ASSERT_KNOWN(AccessKnown, code_valid_i ? code_i : '0)
  // No check that read data is known: the RAM is not reset, and a word never
  // written whole reads back unknown
  `MRJ_ASSERT_KNOWN(StreamKnown, stream_req_i)
  `MRJ_ASSERT(MemorySpace, code_valid_i |-> code_i.space == CODE_SPACE_MEM)
  `MRJ_ASSERT(HeldSpace, held_q |-> access_q.space == CODE_SPACE_MEM)
  `MRJ_COVER(MemoryRead, apb_access && !access_q.write)
  `MRJ_COVER(MemoryWrite, apb_access && access_q.write)
  `MRJ_COVER(AccessWaits, held_q && stream_req_i)

endmodule
