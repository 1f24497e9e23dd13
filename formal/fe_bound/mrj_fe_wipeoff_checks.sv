// Wipe-off as a one-cycle stage from the replayed sample to the mixed sample and step

`include "mrj_formal.svh"

module mrj_fe_wipeoff_checks
  import mrj_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             job_start_i,
    input logic             abort_i,
    input logic             pass_ready_i,
    input rep_t             rep_i,
    input mix_t             mix_i,
    input logic [StepW-1:0] step_i
);

  rep_t rep_q;
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_q          <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      rep_q          <= (job_start_i || abort_i) ? '0 : rep_i;
      out_of_reset_q <= 1'b1;
    end
  end

  `MRJ_PROVE(WipeMixFollowsRep, !rst_ni || (mix_i.valid == rep_q.valid))
  `MRJ_PROVE(
      WipeFlagsFollowRep,
      !rst_ni || !mix_i.valid || (mix_i.seg_last == rep_q.seg_last && mix_i.pass_last == rep_q.pass_last))
  `MRJ_PROVE(WipeStepNeedsMix, !rst_ni || mix_i.valid || step_i == '0)
  `MRJ_PROVE(WipeAlwaysReady, !rst_ni || !out_of_reset_q || pass_ready_i)

endmodule
