// Visit order and block bound on every sequencer instance

// The block bound holds only under the strobe rule, which the fast-strobe
// builds break on purpose
`ifdef MRJ_TRK_FAST_STROBES
`define MRJ_TRK_VISIT_SPACED 1'b0
`else
`define MRJ_TRK_VISIT_SPACED 1'b1
`endif

bind mrj_trk_seq mrj_trk_visit_checks #(
    .Spaced(`MRJ_TRK_VISIT_SPACED)
) u_visit_checks (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_valid_i     (start_valid_i),
    .access_i          (access_o),
    .block_valid_i     (block_i.valid),
    .listed_i          (running | may_start_next),
    .flush_i           (flush_i),
    .flush_allowed_i   (active_q && prev_q.valid && frame_q == FrameW'(VisitEnd)),
    .block_done_valid_i(block_done_valid_o),
    .overrun_i         (overrun_o)
);
