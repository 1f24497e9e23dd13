// Residue builder harness: Weil job starts, aborts and stream and window reads
// from free inputs, for any odd prime

`include "mrj_formal.svh"

module mrj_formal_fe_residue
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

  localparam int unsigned ClearCycles = ResidueEntries / 16;

  `MRJ_RESET_FIRST

  `MRJ_ASSUME(OddPrime, !weil_start_i || (weil_prime_i[0] && weil_prime_i >= ChipW'(3)))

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

  mrj_fe_residue_checks u_checks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weil_start_i (weil_start_i),
      .weil_prime_i (weil_prime_i),
      .abort_i      (abort_i),
      .table_prime_i(table_prime),
      .table_valid_i(table_valid),
      .building_i   (building)
  );

  // Induction helpers: the age follows the clear address, then the marks left.
  // The reader does not see the unit's enum constants, so we compare the encoding.
  localparam logic [1:0] BuildClear = 2'd1;
  localparam logic [1:0] BuildMark = 2'd2;

  logic clearing;
  logic marking;

  assign clearing = u_residue.state_q == BuildClear;
  assign marking  = u_residue.state_q == BuildMark;

  `MRJ_PROVE(HelperClearAge,
             !rst_ni || !clearing || 32'(u_checks.build_age_q) == 32'(u_residue.clear_addr_q) + 1)
  `MRJ_PROVE(
      HelperMarkAge,
      !rst_ni || !marking || 32'(u_checks.build_age_q) + 32'(u_residue.marks_left_q) == ClearCycles + 1 + 32'(u_residue.prime_q >> 1))
  `MRJ_PROVE(
      HelperMarksLeft,
      !rst_ni || !marking || (u_residue.marks_left_q != '0 && u_residue.marks_left_q <= (u_residue.prime_q >> 1)))
  `MRJ_PROVE(
      HelperLimit,
      !rst_ni || !u_checks.build_q || 32'(u_checks.build_limit_q) == ClearCycles + 32'(u_residue.prime_q >> 1))
  `MRJ_PROVE(HelperPrime, !rst_ni || !(clearing || marking) || u_residue.prime_q >= ChipW'(3))

  // A whole build of Np = 3
  `MRJ_REACH(ReachBuildStart, rst_ni && building && u_checks.build_age_q == 16'd2)

  logic unused_outputs;

  assign unused_outputs = ^{stream_gnt, window_gnt, rdata};

endmodule
