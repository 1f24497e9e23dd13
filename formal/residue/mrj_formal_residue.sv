// Residue builder harness: each mark of a build for an odd prime Np up to 61
// lands on b^2 mod Np for b = 1 to (Np-1)/2, computed here directly, and the
// finished table holds T(k) for every k below Np. The harness shadows the
// first 64 table bits from the RAM writes.

`include "mrj_formal.svh"

module mrj_formal_residue
  import mrj_pkg::*;
#(
    localparam int unsigned AddrW = $clog2(ResidueEntries / 16)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        weil_start_i,
    input logic [ChipW-1:0]            weil_prime_i,
    input logic                        abort_i,
    input logic [      1:0]            stream_req_i,
    input logic [      1:0][AddrW-1:0] stream_addr_i,
    input logic                        window_req_i,
    input logic [AddrW-1:0]            window_addr_i
);

  localparam int unsigned MaxPrime = 61;
  localparam int unsigned Entries = 64;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned MaxMarks = (MaxPrime - 1) / 2;
  localparam int unsigned MarkW = $clog2(MaxMarks + 2);
  localparam int unsigned WordBits = 16;
  localparam int unsigned TableWords = Entries / WordBits;

  // Builder states. The proof cannot name the enum members of an instance, so
  // their encodings are repeated here.
  localparam logic [1:0] ClearState = 2'd1;
  localparam logic [1:0] MarkState = 2'd2;

  `MRJ_RESET_FIRST

  // Builds only for odd primes up to 61, bit p set for prime p
  localparam logic [Entries-1:0] OddPrimes = 64'h28208A20_A08A28A8;

  logic prime_ok;

  assign prime_ok = (weil_prime_i < ChipW'(Entries)) && OddPrimes[weil_prime_i[EntryW-1:0]];

  `MRJ_ASSUME(PrimeInSet, !weil_start_i || prime_ok)

  // Unit under proof
  logic [      1:0] stream_gnt;
  logic             window_gnt;
  logic [     15:0] rdata;
  logic [ChipW-1:0] table_prime;
  logic             table_valid;
  logic             building;

  mrj_codegen_residue u_residue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weil_start_i (weil_start_i),
      .weil_prime_i (weil_prime_i),
      .abort_i      (abort_i),
      .stream_req_i (stream_req_i),
      .stream_addr_i(stream_addr_i),
      .stream_gnt_o (stream_gnt),
      .window_req_i (window_req_i),
      .window_addr_i(window_addr_i),
      .window_gnt_o (window_gnt),
      .rdata_o      (rdata),
      .table_prime_o(table_prime),
      .table_valid_o(table_valid),
      .building_o   (building)
  );

  // Build seen from outside: the prime taken and the marks made so far
  logic build_start;
  logic [EntryW-1:0] prime_d, prime_q;
  logic [MarkW-1:0] marks_d, marks_q;
  logic building_q;
  logic abort_q;
  logic build_end;

  assign build_start = weil_start_i && !building && (!table_valid || table_prime != weil_prime_i);
  assign build_end   = building_q && !building && !abort_q;

  // RAM writes
  logic                ram_write;
  logic [   AddrW-1:0] ram_addr;
  logic [WordBits-1:0] ram_wdata;
  logic [WordBits-1:0] ram_mask;
  logic                mark;

  assign ram_write = u_residue.u_ram.req_i && u_residue.u_ram.we_i;
  assign ram_addr  = u_residue.u_ram.addr_i;
  assign ram_wdata = u_residue.u_ram.wdata_i;
  assign ram_mask  = u_residue.u_ram.bmask_i;
  assign mark      = ram_write && (ram_wdata == '1);

  always_comb begin
    prime_d = prime_q;
    marks_d = marks_q;
    if (mark) begin
      marks_d = marks_q + MarkW'(1);
    end
    if (build_start) begin
      prime_d = EntryW'(weil_prime_i);
      marks_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_q    <= '0;
      marks_q    <= '0;
      building_q <= 1'b0;
      abort_q    <= 1'b0;
    end else begin
      prime_q    <= prime_d;
      marks_q    <= marks_d;
      building_q <= building;
      abort_q    <= abort_i;
    end
  end

  // Direct squares: the next mark is b^2 mod Np with b = marks + 1
  logic [MarkW-1:0]    next_base;
  logic [2*MarkW-1:0]  next_square;
  logic [EntryW-1:0]   next_residue;
  logic [AddrW-1:0]    next_word;
  logic [WordBits-1:0] next_mask;

  assign next_base    = marks_q + MarkW'(1);
  assign next_square  = next_base * next_base;
  assign next_residue = EntryW'(next_square % (2 * MarkW)'(prime_q));
  assign next_word    = AddrW'(next_residue / WordBits);
  assign next_mask    = WordBits'(1) << (next_residue % WordBits);

  // Table bits expected after the marks made so far and after a whole build
  logic [Entries-1:0] partial_table;
  logic [Entries-1:0] full_table;

  always_comb begin
    partial_table = '0;
    full_table    = '0;
    for (int base = 1; base <= MaxMarks; base++) begin
      if (2 * base < 32'(prime_q)) begin
        full_table[(base*base)%prime_q] = 1'b1;
        if (base <= 32'(marks_q)) begin
          partial_table[(base*base)%prime_q] = 1'b1;
        end
      end
    end
  end

  // Shadow of the first table bits, known once written
  logic [Entries-1:0] shadow_d, shadow_q;
  logic [Entries-1:0] known_d, known_q;

  always_comb begin
    shadow_d = shadow_q;
    known_d  = known_q;
    if (ram_write && ram_addr < AddrW'(TableWords)) begin
      for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
        if (ram_mask[bit_index]) begin
          shadow_d[ram_addr[1:0]*WordBits+bit_index] = ram_wdata[bit_index];
          known_d[ram_addr[1:0]*WordBits+bit_index]  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      known_q  <= '0;
    end else begin
      shadow_q <= shadow_d;
      known_q  <= known_d;
    end
  end

  // Entries below Np, the only ones a Weil job reads
  logic [Entries-1:0] in_table;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      in_table[entry] = (entry < 32'(prime_q));
    end
  end

  // Every mark is the direct square, and a build makes exactly (Np-1)/2 of them
  `MRJ_PROVE(MarkIsSquare, !rst_ni || !mark || (ram_addr == next_word && ram_mask == next_mask))
  `MRJ_PROVE(MarkCount, !rst_ni || !mark || 32'(marks_q) < 32'(prime_q) / 2)
  `MRJ_PROVE(EndCount, !rst_ni || !build_end || 32'(marks_q) == 32'(prime_q) / 2)
  `MRJ_PROVE(EndPrime, !rst_ni || !build_end || (table_valid && table_prime == 14'(prime_q)))

  // The finished table: T(k) = 1 exactly for the nonzero squares below Np
  `MRJ_PROVE(
      EndTable,
      !rst_ni || !build_end || (((known_q & in_table) == in_table) && ((shadow_q ^ full_table) & in_table) == '0))

  // Helper invariant: while marking, the table shows the squares of 1 to marks
  `MRJ_PROVE(
      MarkTable,
      !rst_ni || u_residue.state_q != MarkState || (((known_q & in_table) == in_table) && ((shadow_q ^ partial_table) & in_table) == '0))

  // Helper invariants for induction: the builder's registers against the direct values
  logic clearing;
  logic marking;

  assign clearing = (u_residue.state_q == ClearState);
  assign marking  = (u_residue.state_q == MarkState);

  // Table bits already cleared by this build
  logic [Entries-1:0] cleared;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      cleared[entry] = (32'(u_residue.clear_addr_q) > entry / WordBits);
    end
  end

  `MRJ_PROVE(HelperPrime, !rst_ni || !building || u_residue.prime_q == 14'(prime_q))
  `MRJ_PROVE(HelperPrimeOk, !rst_ni || !building || OddPrimes[prime_q])
  `MRJ_PROVE(HelperClearMarks, !rst_ni || !clearing || marks_q == '0)
  `MRJ_PROVE(HelperCleared, !rst_ni || !clearing || (known_q & ~shadow_q & cleared) == cleared)
  `MRJ_PROVE(HelperSquare, !rst_ni || !marking || u_residue.square_q == 14'(next_residue))
  `MRJ_PROVE(HelperStep, !rst_ni || !marking || u_residue.step_q == 15'(2 * next_base + 1))
  `MRJ_PROVE(HelperLeft,
             !rst_ni || !marking || 32'(u_residue.marks_left_q) + 32'(marks_q) == 32'(prime_q) / 2)

  `MRJ_REACH(Build61, build_end && prime_q == EntryW'(61))
  `MRJ_REACH(Build3, build_end && prime_q == EntryW'(3))

  logic unused_outputs;

  assign unused_outputs = ^{stream_gnt, window_gnt, rdata};

endmodule
