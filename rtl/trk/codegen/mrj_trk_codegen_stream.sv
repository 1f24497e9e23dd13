// One chip stream of a Weil or memory-code channel
//
// The stream holds the chips read ahead, chip 0 first, and reads the next chunk
// of up to 16 chips whenever there is room for a whole one. A chunk never
// crosses a RAM word, the end of the table, the end of the code or the edges
// of the Weil insertion, so each one is a single read shifted into place. The
// chunk is worked out a cycle ahead from the registered read position, and
// only one chunk is in flight, so the state given out never counts a chunk
// whose chips have not arrived.

`include "mrj_assert.svh"

module mrj_trk_codegen_stream
  import mrj_trk_pkg::*;
#(
    parameter bit Second = 1'b0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  trk_stream_code_t                     code_i,
    input  logic              [       ChipW-1:0] prime_i,
    input  logic                                 load_i,
    input  trk_stream_state_t                    load_state_i,
    input  logic                                 fill_i,
    input  logic                                 window_i,
    input  logic              [   ChipStepW-1:0] step_i,
    output logic                                 req_o,
    output logic              [ StreamAddrW-1:0] addr_o,
    input  logic                                 gnt_i,
    input  logic              [ResidueWordW-1:0] rdata_i,
    output logic              [ StreamChips-1:0] chips_o,
    output logic                                 full_o,
    output trk_stream_state_t                    state_o
);

  localparam int unsigned WideW = ChipW + 1;
  localparam int unsigned WordOffsetW = $clog2(ChunkChips);
  localparam int unsigned InsertPosW = $clog2(InsertChips);
  localparam logic [StreamCountW-1:0] RoomLimit = StreamCountW'(StreamChips - ChunkChips);

  typedef struct packed {
    logic [ChunkLenW-1:0]   len;
    logic [WordOffsetW-1:0] offset;
    logic                   constant;
    logic [InsertChips-1:0] insert;
    logic [StreamAddrW-1:0] addr;
    logic [ChipW-1:0]       next_chip;
    logic [ChipW-1:0]       next_index;
  } chunk_t;

  typedef struct packed {
    logic [ChunkLenW-1:0]   len;
    logic [WordOffsetW-1:0] offset;
    logic                   constant;
    logic [InsertChips-1:0] insert;
    logic [ChipW-1:0]       chip;
    logic [ChipW-1:0]       index;
  } flight_t;

  function automatic logic [ChunkLenW-1:0] capped(logic [WideW-1:0] value);
    return value > WideW'(ChunkChips) ? ChunkLenW'(ChunkChips) : ChunkLenW'(value);
  endfunction

  function automatic logic [ChunkLenW-1:0] smaller(logic [ChunkLenW-1:0] a,
                                                   logic [ChunkLenW-1:0] b);
    return a < b ? a : b;
  endfunction

  trk_stream_state_t state_q, state_d;

  // Reload indices of this stream
  logic insert_mode;
  logic [WideW-1:0] region_first;
  logic [WideW-1:0] region_end;
  logic [ChipW-1:0] wrap_first;
  logic [ChipW-1:0] region_first_index;
  logic [ChipW-1:0] wrap_index;
  logic [ChipW-1:0] region_index;

  function automatic logic [ChipW-1:0] plus_index(logic [ChipW-1:0] index, logic [ChipW-1:0] offset,
                                                  logic [ChipW-1:0] prime);
    logic [WideW-1:0] sum;
    sum = WideW'(index) + WideW'(offset);
    return sum >= WideW'(prime) ? ChipW'(sum - WideW'(prime)) : ChipW'(sum);
  endfunction

  assign insert_mode        = code_i.weil && code_i.weil_mode == TRK_WEIL_INSERT;
  assign region_first       = WideW'(code_i.weil_pos) - 1'b1;
  assign region_end         = WideW'(code_i.weil_pos) + WideW'(InsertChips - 1);
  assign region_first_index = ChipW'(region_first);
  assign wrap_first         = insert_mode ? '0 : region_first_index;

  if (Second) begin : g_second
    assign wrap_index   = plus_index(wrap_first, code_i.weil_index, prime_i);
    assign region_index = plus_index(region_first_index, code_i.weil_index, prime_i);
  end else begin : g_first
    assign wrap_index   = wrap_first;
    assign region_index = region_first_index;
  end

  // Next chunk
  chunk_t chunk_d, chunk_q;
  logic chunk_valid_q;

  always_comb begin
    logic in_region;
    logic before_region;
    logic [WideW-1:0] chip;
    logic [WideW-1:0] index;
    logic [WideW-1:0] chip_sum;
    logic [WideW-1:0] index_sum;
    logic [InsertPosW-1:0] insert_pos;

    chip          = WideW'(state_q.chip);
    index         = WideW'(state_q.index);
    in_region     = insert_mode && chip >= region_first && chip < region_end;
    before_region = insert_mode && chip < region_first;

    chunk_d.len   = capped(WideW'(code_i.code_len) - chip);
    if (!code_i.weil) begin
      chunk_d.len =
          smaller(chunk_d.len, capped(WideW'(ChunkChips) - WideW'(chip[WordOffsetW-1:0])));
    end else if (in_region) begin
      chunk_d.len = smaller(chunk_d.len, capped(region_end - chip));
    end else begin
      chunk_d.len =
          smaller(chunk_d.len, capped(WideW'(ChunkChips) - WideW'(index[WordOffsetW-1:0])));
      chunk_d.len = smaller(chunk_d.len, capped(WideW'(prime_i) - index));
      if (before_region) begin
        chunk_d.len = smaller(chunk_d.len, capped(region_first - chip));
      end
    end

    insert_pos = InsertPosW'(chip - region_first);
    chunk_d.constant = in_region;
    chunk_d.insert = Second ? '0 : WeilInsert >> insert_pos;
    chunk_d.offset = code_i.weil ? index[WordOffsetW-1:0] : chip[WordOffsetW-1:0];
    chunk_d.addr      = code_i.weil ? StreamAddrW'(index[ChipW-1:WordOffsetW])
                                    : {code_i.mem_slot, chip[ChipW-3:WordOffsetW]};

    // Read position after the chunk
    chip_sum = chip + WideW'(chunk_d.len);
    index_sum = index + WideW'(chunk_d.len);
    if (chip_sum == WideW'(code_i.code_len)) begin
      chunk_d.next_chip  = '0;
      chunk_d.next_index = wrap_index;
    end else begin
      chunk_d.next_chip = ChipW'(chip_sum);
      if (insert_mode && chip_sum == region_end) begin
        chunk_d.next_index = region_index;
      end else if (in_region) begin
        chunk_d.next_index = state_q.index;
      end else if (index_sum == WideW'(prime_i)) begin
        chunk_d.next_index = '0;
      end else begin
        chunk_d.next_index = ChipW'(index_sum);
      end
    end
    if (!code_i.weil) begin
      chunk_d.next_index = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    chunk_q <= chunk_d;
  end

  // Request, one chunk in flight. Insertion chunks need no read and take the
  // same path so that chunks always arrive two cycles after they are taken.
  logic issued_q;
  logic arrive_q;
  logic in_flight;
  logic room;
  logic take;
  flight_t flight_q;

  assign in_flight = issued_q || arrive_q;
  assign room      = state_q.count <= RoomLimit;
  assign req_o     = fill_i && chunk_valid_q && !in_flight && room && !chunk_q.constant;
  assign addr_o    = chunk_q.addr;
  assign take      = fill_i && chunk_valid_q && !in_flight && room && (chunk_q.constant || gnt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
      issued_q      <= 1'b0;
      arrive_q      <= 1'b0;
    end else begin
      chunk_valid_q <= !(take || load_i);
      issued_q      <= take && !load_i;
      arrive_q      <= issued_q && !load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      flight_q <= '{
          len: chunk_q.len,
          offset: chunk_q.offset,
          constant: chunk_q.constant,
          insert: chunk_q.insert,
          chip: state_q.chip,
          index: state_q.index
      };
    end
  end

  // Arriving chips
  logic [ResidueWordW-1:0] arrived;
  logic [ResidueWordW-1:0] arrived_mask;
  logic [StreamCountW-1:0] kept;

  assign arrived = flight_q.constant ? ResidueWordW'(flight_q.insert) : rdata_i >> flight_q.offset;
  assign arrived_mask = arrived & ~({ResidueWordW{1'b1}} << flight_q.len);
  assign kept = state_q.count - StreamCountW'(step_i);

  trk_stream_state_t advanced;

  always_comb begin
    advanced       = state_q;
    advanced.chips = state_q.chips >> step_i;
    advanced.count = kept;
    if (arrive_q) begin
      advanced.chips = advanced.chips | (StreamChips'(arrived_mask) << kept);
      advanced.count = kept + StreamCountW'(flight_q.len);
    end
  end

  always_comb begin
    state_d = advanced;
    if (take) begin
      state_d.chip  = chunk_q.next_chip;
      state_d.index = chunk_q.next_index;
    end
    if (load_i) begin
      state_d = load_state_i;
    end
  end

  always_ff @(posedge clk_i) begin
    state_q <= state_d;
  end

  // State after this cycle without the chunk in flight, which the next visit
  // reads again. A load in the same cycle belongs to the next visit.
  always_comb begin
    state_o = advanced;
    if (issued_q) begin
      state_o.chip  = flight_q.chip;
      state_o.index = flight_q.index;
    end
  end

  assign chips_o = state_q.chips;

  // The table and, for the first stream, the Weil index are the caller's
  logic unused_code;
  assign unused_code = ^{code_i.weil_table, code_i.weil_index};
  assign full_o = !room && !in_flight;

  // Assertions
  `MRJ_ASSERT_KNOWN(ControlKnown, {load_i, fill_i, req_o, take})
  `MRJ_ASSERT(StepBounded, step_i <= ChipStepW'(StreamStepsMax))
  `MRJ_ASSERT(WindowFilled, window_i |-> state_q.count >= StreamCountW'(WindowChips))
  `MRJ_ASSERT(NextWindowFilled,
              window_i && step_i != '0 && !load_i |-> state_d.count >= StreamCountW'(WindowChips))
  `MRJ_ASSERT(ChipInCode, fill_i && chunk_valid_q |-> state_q.chip < code_i.code_len)
  `MRJ_ASSERT(IndexInTable, fill_i && chunk_valid_q && code_i.weil |-> state_q.index < prime_i)
  `MRJ_ASSERT(ChunkNotEmpty, take |-> chunk_q.len != '0)
  `MRJ_ASSERT(ArrivalFits, arrive_q |-> 32'(kept) + 32'(flight_q.len) <= StreamChips)
  `MRJ_ASSERT(GrantOfRequest, gnt_i |-> req_o)
  `MRJ_COVER(InsertChunk, take && chunk_q.constant)
  `MRJ_COVER(ShortChunk, take && chunk_q.len == ChunkLenW'(1))

endmodule
