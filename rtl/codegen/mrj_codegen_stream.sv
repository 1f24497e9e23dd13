// Prefetched bit stream from a table of 16-bit words (residue table or memory code).
// The fetch side walks the same index sequence as the consumer, wrapping at the
// table limit and jumping back to the start index after each code period, and
// reads whole words into a 32-entry ring. A word is requested while at most 16
// entries are held or in flight, so one read per 16 entries keeps up.

`include "mrj_assert.svh"

module mrj_codegen_stream
  import mrj_pkg::*;
#(
    parameter int unsigned AddrW = 10
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             active_i,
    input  logic             restore_i,
    input  logic [ChipW-1:0] index_i,
    input  logic [ChipW-1:0] remain_i,
    input  logic [ChipW-1:0] limit_i,
    input  logic [ChipW-1:0] start_i,
    input  logic [ChipW-1:0] period_i,
    output logic             req_o,
    output logic [AddrW-1:0] addr_o,
    input  logic             gnt_i,
    input  logic [     15:0] rdata_i,
    input  logic             pop_i,
    output logic             valid_o,
    output logic             bit_o
);

  localparam int unsigned RingSize = 32;
  localparam int unsigned RingW = $clog2(RingSize);
  localparam int unsigned WordBits = 16;
  localparam int unsigned OffsetW = $clog2(WordBits);
  localparam int unsigned CountW = OffsetW + 1;

  typedef struct packed {
    logic               valid;
    logic [RingW-1:0]   dest;
    logic [OffsetW-1:0] offset;
    logic [CountW-1:0]  count;
  } fetch_meta_t;

  logic [ChipW-1:0] fetch_d, fetch_q;
  logic [ChipW-1:0] to_limit_d, to_limit_q;
  logic [ChipW-1:0] remain_d, remain_q;
  logic [RingW:0] level_d, level_q;
  logic [RingW-1:0] write_ptr_d, write_ptr_q;
  logic [RingW-1:0] read_ptr_d, read_ptr_q;
  logic [RingSize-1:0] ring_valid_d, ring_valid_q;
  logic [RingSize-1:0] ring_d, ring_q;
  fetch_meta_t issued_d, issued_q;
  fetch_meta_t arrived_q;
  logic [ChipW-1:0] restart_to_limit_q;

  logic [CountW-1:0] head_count;
  logic [CountW-1:0] fetch_count;
  logic remain_near;
  logic to_limit_near;
  logic period_first;
  logic limit_first;
  logic issue;

  // Entries of the next read, up to the end of the word, the table or the period
  assign head_count = CountW'(WordBits) - CountW'(fetch_q[OffsetW-1:0]);
  // Only the low bits take part once the upper bits are known to be zero
  assign remain_near = remain_q[ChipW-1:CountW] == '0;
  assign to_limit_near = to_limit_q[ChipW-1:CountW] == '0;
  assign period_first = remain_near && (remain_q[CountW-1:0] <= head_count) &&
      (!to_limit_near || (remain_q[CountW-1:0] <= to_limit_q[CountW-1:0]));
  assign limit_first = !period_first && to_limit_near && (to_limit_q[CountW-1:0] <= head_count);

  always_comb begin
    fetch_count = head_count;
    if (period_first) begin
      fetch_count = remain_q[CountW-1:0];
    end else if (limit_first) begin
      fetch_count = to_limit_q[CountW-1:0];
    end
  end

  assign req_o = active_i && !restore_i && (level_q <= (RingW + 1)'(WordBits)) &&
      (remain_q != '0) && (to_limit_q != '0);
  assign addr_o = fetch_q[OffsetW+:AddrW];
  assign issue = req_o && gnt_i;

  // Fetch position. The three outcomes are formed side by side and selected last,
  // to keep the subtractions off the read count.
  always_comb begin
    fetch_d    = fetch_q;
    to_limit_d = to_limit_q;
    remain_d   = remain_q;
    issued_d   = '0;
    if (restore_i) begin
      fetch_d    = index_i;
      to_limit_d = limit_i - index_i;
      remain_d   = remain_i;
      // A restore past the last entry of a period starts the next period, so the
      // stream never waits with nothing left to fetch.
      if (remain_i == '0) begin
        fetch_d    = start_i;
        to_limit_d = restart_to_limit_q;
        remain_d   = period_i;
      end
    end else if (issue) begin
      issued_d = '{
          valid: 1'b1,
          dest: write_ptr_q,
          offset: fetch_q[OffsetW-1:0],
          count: fetch_count
      };
      if (period_first) begin
        fetch_d    = start_i;
        to_limit_d = restart_to_limit_q;
        remain_d   = period_i;
      end else if (limit_first) begin
        fetch_d    = '0;
        to_limit_d = limit_i;
        remain_d   = remain_q - to_limit_q;
      end else begin
        fetch_d    = {fetch_q[ChipW-1:OffsetW] + 1'b1, OffsetW'(0)};
        to_limit_d = to_limit_q - ChipW'(head_count);
        remain_d   = remain_q - ChipW'(head_count);
      end
    end
  end

  // Ring pointers and fill level
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    level_d     = level_q;
    if (restore_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      level_d     = '0;
    end else begin
      if (issue) begin
        write_ptr_d = write_ptr_q + RingW'(fetch_count);
      end
      if (pop_i) begin
        read_ptr_d = read_ptr_q + 1'b1;
      end
      level_d = level_q + (issue ? (RingW + 1)'(fetch_count) : '0) - (RingW + 1)'(pop_i);
    end
  end

  // Ring contents, written two cycles after the grant
  always_comb begin
    logic [RingW-1:0] slot;
    ring_d       = ring_q;
    ring_valid_d = ring_valid_q;
    if (pop_i) begin
      ring_valid_d[read_ptr_q] = 1'b0;
    end
    for (int unsigned pos = 0; pos < RingSize; pos++) begin
      slot = RingW'(pos) - arrived_q.dest;
      if (arrived_q.valid && (CountW'(slot) < arrived_q.count)) begin
        ring_d[pos]       = rdata_i[OffsetW'(slot)+arrived_q.offset];
        ring_valid_d[pos] = 1'b1;
      end
    end
    if (restore_i) begin
      ring_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= '0;
      to_limit_q   <= '0;
      remain_q     <= '0;
      level_q      <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      ring_valid_q <= '0;
      issued_q     <= '0;
      arrived_q    <= '0;
    end else begin
      fetch_q      <= fetch_d;
      to_limit_q   <= to_limit_d;
      remain_q     <= remain_d;
      level_q      <= level_d;
      write_ptr_q  <= write_ptr_d;
      read_ptr_q   <= read_ptr_d;
      ring_valid_q <= ring_valid_d;
      issued_q     <= issued_d;
      arrived_q    <= restore_i ? '0 : issued_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ring_q <= ring_d;
  end

  // Job constant, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_to_limit_q <= '0;
    end else begin
      restart_to_limit_q <= limit_i - start_i;
    end
  end

  assign valid_o = ring_valid_q[read_ptr_q];
  assign bit_o   = ring_q[read_ptr_q];

  `MRJ_ASSERT(PopOnlyValid, pop_i |-> valid_o)
  `MRJ_ASSERT(LevelInRange, level_q <= (RingW + 1)'(RingSize))
  `MRJ_ASSERT(FetchCountNonZero, issue |-> fetch_count != '0)
  `MRJ_ASSERT(FetchInsideLimit, active_i && !restore_i && remain_q != '0 |-> fetch_q < limit_i)
  `MRJ_ASSERT_KNOWN(RequestKnown, req_o)

  `MRJ_COVER(ReadEndsPeriod, issue && period_first)
  `MRJ_COVER(ReadEndsTable, issue && limit_first)
  `MRJ_COVER(RingFull, level_q == (RingW + 1)'(RingSize))

endmodule
