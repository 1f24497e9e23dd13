// Assertion macros for every module of the engine

`ifndef MRJ_ASSERT_SVH
`define MRJ_ASSERT_SVH

`ifndef SYNTHESIS
`define MRJ_ASSERTIONS_ON
`endif

`ifdef MRJ_ASSERTIONS_ON

// Concurrent assertion on clk_i, disabled in reset
`define MRJ_ASSERT(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("%m: %s failed", `"NAME`");

// Signal known outside reset
`define MRJ_ASSERT_KNOWN(NAME, SIG) \
  `MRJ_ASSERT(NAME, !$isunknown(SIG))

// A valid that is not taken holds its payload
`define MRJ_ASSERT_STABLE(NAME, VALID, READY, DATA) \
  `MRJ_ASSERT(NAME, (VALID) && !(READY) |=> (VALID) && $stable(DATA))

// Cover point
`define MRJ_COVER(NAME, PROP) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

// Deferred immediate check, for blocks that no clock reaches
`define MRJ_ASSERT_FINAL(NAME, COND) \
  NAME : assert final (COND) \
  else $error("%m: %s failed", `"NAME`");

// Elaboration check on parameters
`define MRJ_STATIC_ASSERT(NAME, COND) \
  if (!(COND)) begin : NAME \
    $error("%m: %s failed", `"NAME`"); \
  end

`else

`define MRJ_ASSERT(NAME, PROP)
`define MRJ_ASSERT_KNOWN(NAME, SIG)
`define MRJ_ASSERT_STABLE(NAME, VALID, READY, DATA)
`define MRJ_COVER(NAME, PROP)
`define MRJ_ASSERT_FINAL(NAME, COND)
`define MRJ_STATIC_ASSERT(NAME, COND)

`endif

`endif
