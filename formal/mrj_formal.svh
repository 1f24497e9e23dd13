// Harness checks: immediate in the proofs, concurrent and fatal in simulation

`ifndef MRJ_FORMAL_SVH
`define MRJ_FORMAL_SVH

`ifdef FORMAL

`define MRJ_PROVE(NAME, EXPR) \
  always_comb begin : NAME \
    assert (EXPR); \
  end

`define MRJ_ASSUME(NAME, EXPR) \
  always_comb begin : NAME \
    assume (EXPR); \
  end

`define MRJ_REACH(NAME, EXPR) \
  always_comb begin : NAME \
    cover (EXPR); \
  end

// The proof starts in reset
`define MRJ_RESET_FIRST \
  logic formal_first_q = 1'b1; \
  always_ff @(posedge clk_i) formal_first_q <= 1'b0; \
  always_comb begin : ResetFirst \
    assume (!formal_first_q || !rst_ni); \
  end

`else

`define MRJ_RESET_FIRST \
  logic formal_first_q = 1'b1; \
  always_ff @(posedge clk_i) formal_first_q <= 1'b0;

`define MRJ_REACH(NAME, EXPR)

`define MRJ_PROVE(NAME, EXPR) \
  NAME : assert property (@(posedge clk_i) (EXPR)) \
    else $fatal(1, "TEST FAILED: %m: %s", `"NAME`");

// The simulation stimulus must meet every assumption of the proof
`define MRJ_ASSUME(NAME, EXPR) \
  NAME : assert property (@(posedge clk_i) (EXPR)) \
    else $fatal(1, "TEST FAILED: %m: stimulus broke %s", `"NAME`");

`endif

`endif
