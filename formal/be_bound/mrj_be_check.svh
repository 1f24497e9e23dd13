// Check macros of the back-end bound proofs

`ifndef MRJ_BE_CHECK_SVH
`define MRJ_BE_CHECK_SVH

`include "mrj_formal.svh"

// A unit's properties are proved by k-induction in its main task. A total bound
// is proved in a task of its own, which takes them as proved. Simulation checks
// both.
`ifdef MRJ_BE_TOTAL
`define MRJ_KIND(NAME, EXPR) `MRJ_ASSUME(NAME, EXPR)
`define MRJ_TOTAL(NAME, EXPR) `MRJ_PROVE(NAME, EXPR)
`elsif FORMAL
`define MRJ_KIND(NAME, EXPR) `MRJ_PROVE(NAME, EXPR)
`define MRJ_TOTAL(NAME, EXPR)
`else
`define MRJ_KIND(NAME, EXPR) `MRJ_PROVE(NAME, EXPR)
`define MRJ_TOTAL(NAME, EXPR) `MRJ_PROVE(NAME, EXPR)
`endif

`endif
