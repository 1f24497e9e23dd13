// Residue table build: over within 1,025 + (Np - 1)/2 cycles of its start

`include "mrj_formal.svh"

module mrj_fe_residue_checks
  import mrj_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             weil_start_i,
    input logic [ChipW-1:0] weil_prime_i,
    input logic             abort_i,
    input logic [ChipW-1:0] table_prime_i,
    input logic             table_valid_i,
    input logic             building_i
);

  localparam int unsigned ClearCycles = ResidueEntries / 16;
  localparam int unsigned AgeW = 16;

  logic build_start;
  logic build_q;
  logic [AgeW-1:0] build_age_q;
  logic [AgeW-1:0] build_limit_q;

  assign build_start = weil_start_i && (!table_valid_i || table_prime_i != weil_prime_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q       <= 1'b0;
      build_age_q   <= '0;
      build_limit_q <= '0;
    end else if (abort_i) begin
      build_q <= 1'b0;
    end else if (build_start) begin
      build_q       <= 1'b1;
      build_age_q   <= AgeW'(1);
      build_limit_q <= AgeW'(ClearCycles) + AgeW'(weil_prime_i >> 1);
    end else if (build_q && build_age_q != '1) begin
      build_age_q <= build_age_q + AgeW'(1);
    end
  end

  // A job starts only once the previous one has released the table
  `MRJ_ASSUME(ResStartWhenIdle, !rst_ni || !weil_start_i || !building_i)

  `MRJ_PROVE(ResBuildOnlyWhenStarted, !rst_ni || !building_i || build_q)
  `MRJ_PROVE(ResBuildBound, !rst_ni || !building_i || build_age_q <= build_limit_q)

endmodule
