// Job tracking and the flush check shared by the unit harnesses

`ifndef MRJ_FORMAL_FLUSH_SVH
`define MRJ_FORMAL_FLUSH_SVH

// Running job, its descriptor held from the start, and the cycles since an
// abort that no job start has followed yet. IDLE is the unit's idle flag.
`define MRJ_FLUSH_CHECK(IDLE) \
  localparam int unsigned IdleLimit = 64; \
  job_desc_t  job_q; \
  job_desc_t  job; \
  logic       job_on_q; \
  logic       flushing_q; \
  logic [6:0] flush_age_q; \
  assign job = job_start_i ? job_next_i : job_q; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      job_q       <= '0; \
      job_on_q    <= 1'b0; \
      flushing_q  <= 1'b0; \
      flush_age_q <= '0; \
    end else if (job_start_i) begin \
      job_q      <= job_next_i; \
      job_on_q   <= 1'b1; \
      flushing_q <= 1'b0; \
    end else if (abort_i) begin \
      job_on_q    <= 1'b0; \
      flushing_q  <= 1'b1; \
      flush_age_q <= '0; \
    end else if (flushing_q && flush_age_q != '1) begin \
      flush_age_q <= flush_age_q + 7'd1; \
    end \
  end \
  `MRJ_PROVE(IdleAfterAbort, !rst_ni || !flushing_q || 32'(flush_age_q) + 1 < IdleLimit || (IDLE)) \
  `MRJ_PROVE(HelperNoJob, !rst_ni || !flushing_q || !job_on_q) \
  `MRJ_REACH(BusyAtAbort, rst_ni && abort_i && !job_start_i && !(IDLE))

`endif
