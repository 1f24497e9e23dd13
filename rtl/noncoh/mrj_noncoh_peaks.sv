// Top-4 peak list of the noncoherent stage.
// A kept cell is compared with every entry in stage A, and the list is updated in
// stage B. The list can change under a cell in stage A, so its match and order flags
// are moved with the entries when stage B updates the list, and the cell in stage B
// gets its own pair of flags for the cell behind it.

`include "mrj_assert.svh"

module mrj_noncoh_peaks
  import mrj_pkg::*;
(
    input  logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the reset in the assertions' disable condition as a synchronous use.
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 clear_i,
    input  logic                 age_i,
    input  logic  [    PhaseW:0] code_span_i,
    input  logic  [         7:0] excl_phase_i,
    input  logic  [         5:0] excl_bin_i,
    input  logic  [   FftPosW:0] fft_points_i,
    input  peak_t                cell_i,
    input  logic  [ BranchW-1:0] cell_branch_i,
    input  logic  [ FftPosW-1:0] cell_wrapped_bin_i,
    output peak_t [NumPeaks-1:0] peaks_o,
    output logic                 top_fresh_o,
    output logic  [ BranchW-1:0] top_branch_o,
    output logic                 busy_o
);

  localparam int unsigned SelW = 3;
  localparam logic [SelW-1:0] SelCell = SelW'(NumPeaks);
  localparam logic [SelW-1:0] SelNone = SelW'(NumPeaks + 1);
  localparam int unsigned RankW = $clog2(NumPeaks + 1);

  typedef struct packed {
    peak_t              peak;
    logic [BranchW-1:0] branch;
    logic [FftPosW-1:0] wrapped_bin;
    logic               fresh;
  } entry_t;

  entry_t [NumPeaks-1:0] entry_q;
  entry_t [NumPeaks-1:0] entry_d;

  entry_t                stage_q;
  logic   [NumPeaks-1:0] stage_match_q;
  logic   [NumPeaks-1:0] stage_match_d;
  logic   [NumPeaks-1:0] stage_not_smaller_q;
  logic   [NumPeaks-1:0] stage_not_smaller_d;

  logic   [    PhaseW:0] phase_far_q;
  logic   [   FftPosW:0] bin_far_q;
  logic   [ FftPosW-1:0] bin_mask_q;

  entry_t                incoming;
  logic   [NumPeaks-1:0] in_match;
  logic   [NumPeaks-1:0] in_not_smaller;
  logic                  in_match_stage;
  logic                  in_not_smaller_stage;

  logic   [NumPeaks-1:0] hit;
  logic   [NumPeaks-1:0] outranks;
  logic   [NumPeaks-1:0] keep;
  logic                  drop;
  logic   [   RankW-1:0] insert_rank;
  logic   [   RankW-1:0] kept_before;
  logic   [   RankW-1:0] dest_rank            [NumPeaks];
  logic   [    SelW-1:0] select               [NumPeaks];

  // Far limits, so a distance is near when at most the window or at least the far limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_far_q <= '0;
      bin_far_q   <= '0;
      bin_mask_q  <= '0;
    end else begin
      phase_far_q <= ({8'd0, excl_phase_i} >= code_span_i) ? '0 :
          code_span_i - {8'd0, excl_phase_i};
      bin_far_q <= ({1'b0, excl_bin_i} >= fft_points_i) ? '0 : fft_points_i - {1'b0, excl_bin_i};
      bin_mask_q <= FftPosW'(fft_points_i - 1'b1);
    end
  end

  function automatic logic near(
      input logic [PhaseW-1:0] phase_a, input logic [PhaseW-1:0] phase_b,
      input logic [FftPosW-1:0] wrapped_a, input logic [FftPosW-1:0] wrapped_b,
      input logic [7:0] excl_phase, input logic [PhaseW:0] phase_far, input logic [5:0] excl_bin,
      input logic [FftPosW:0] bin_far, input logic [FftPosW-1:0] bin_mask);
    logic [   PhaseW:0] forward;
    logic [   PhaseW:0] backward;
    logic [   PhaseW:0] phase_dist;
    logic [FftPosW-1:0] bin_dist;
    logic               phase_near;
    logic               bin_near;
    forward    = {1'b0, phase_a} - {1'b0, phase_b};
    backward   = {1'b0, phase_b} - {1'b0, phase_a};
    phase_dist = forward[PhaseW] ? backward : forward;
    phase_near = (phase_dist <= {8'd0, excl_phase}) || (phase_dist >= phase_far);
    bin_dist   = (wrapped_a - wrapped_b) & bin_mask;
    bin_near   = (bin_dist <= excl_bin) || ({1'b0, bin_dist} >= bin_far);
    return phase_near && bin_near;
  endfunction

  // Stage A
  always_comb begin
    incoming             = '0;
    incoming.peak        = cell_i;
    incoming.branch      = cell_branch_i;
    incoming.wrapped_bin = cell_wrapped_bin_i;
    incoming.fresh       = 1'b1;
    for (int j = 0; j < NumPeaks; j++) begin
      in_match[j] = near(
        cell_i.phase,
        entry_q[j].peak.phase,
        cell_wrapped_bin_i,
        entry_q[j].wrapped_bin,
        excl_phase_i,
        phase_far_q,
        excl_bin_i,
        bin_far_q,
        bin_mask_q
      );
      in_not_smaller[j] = entry_q[j].peak.value >= cell_i.value;
    end
    in_match_stage = near(
      cell_i.phase,
      stage_q.peak.phase,
      cell_wrapped_bin_i,
      stage_q.wrapped_bin,
      excl_phase_i,
      phase_far_q,
      excl_bin_i,
      bin_far_q,
      bin_mask_q
    );
    in_not_smaller_stage = stage_q.peak.value >= cell_i.value;
  end

  // Stage B
  always_comb begin
    hit      = '0;
    outranks = '0;
    for (int j = 0; j < NumPeaks; j++) begin
      hit[j]      = entry_q[j].peak.valid && stage_match_q[j];
      outranks[j] = entry_q[j].peak.valid && stage_not_smaller_q[j];
    end
    drop = !stage_q.peak.valid || |(hit & outranks);

    for (int j = 0; j < NumPeaks; j++) begin
      keep[j] = entry_q[j].peak.valid && !hit[j];
    end

    // Kept entries close up, the cell goes after the kept entries at least as large
    insert_rank = '0;
    kept_before = '0;
    for (int j = 0; j < NumPeaks; j++) begin
      dest_rank[j] = outranks[j] ? kept_before : kept_before + 1'b1;
      if (keep[j]) begin
        kept_before = kept_before + 1'b1;
        if (outranks[j]) begin
          insert_rank = insert_rank + 1'b1;
        end
      end
    end

    for (int s = 0; s < NumPeaks; s++) begin
      if (drop) begin
        select[s] = SelW'(s);
      end else if (insert_rank == RankW'(s)) begin
        select[s] = SelCell;
      end else begin
        select[s] = SelNone;
        for (int j = 0; j < NumPeaks; j++) begin
          if (keep[j] && dest_rank[j] == RankW'(s)) begin
            select[s] = SelW'(j);
          end
        end
      end
    end
  end

  // Move the list and the flags of the cell entering stage B
  always_comb begin
    for (int s = 0; s < NumPeaks; s++) begin
      entry_d[s]             = '0;
      stage_match_d[s]       = 1'b0;
      stage_not_smaller_d[s] = 1'b0;
      if (select[s] == SelCell) begin
        entry_d[s]             = stage_q;
        stage_match_d[s]       = in_match_stage;
        stage_not_smaller_d[s] = in_not_smaller_stage;
      end else if (select[s] != SelNone) begin
        for (int j = 0; j < NumPeaks; j++) begin
          if (select[s] == SelW'(j)) begin
            entry_d[s]             = entry_q[j];
            stage_match_d[s]       = in_match[j];
            stage_not_smaller_d[s] = in_not_smaller[j];
          end
        end
      end
      if (age_i) begin
        entry_d[s].fresh = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q             <= '0;
      stage_q             <= '0;
      stage_match_q       <= '0;
      stage_not_smaller_q <= '0;
    end else if (clear_i) begin
      entry_q             <= '0;
      stage_q             <= '0;
      stage_match_q       <= '0;
      stage_not_smaller_q <= '0;
    end else begin
      entry_q             <= entry_d;
      stage_q             <= incoming;
      stage_match_q       <= stage_match_d;
      stage_not_smaller_q <= stage_not_smaller_d;
    end
  end

  always_comb begin
    for (int s = 0; s < NumPeaks; s++) begin
      peaks_o[s] = entry_q[s].peak;
    end
  end

  assign top_fresh_o  = entry_q[0].peak.valid && entry_q[0].fresh;
  assign top_branch_o = entry_q[0].branch;
  assign busy_o       = cell_i.valid || stage_q.peak.valid;

  // List invariants
  for (genvar s = 1; s < NumPeaks; s++) begin : g_order
    `MRJ_ASSERT(ListPacked, entry_q[s].peak.valid |-> entry_q[s-1].peak.valid)
    `MRJ_ASSERT(ListSorted,
                entry_q[s].peak.valid |-> entry_q[s-1].peak.value >= entry_q[s].peak.value)
  end
  `MRJ_ASSERT(NoAgeWhileBusy, age_i |-> !busy_o)
  `MRJ_ASSERT_KNOWN(CellValidKnown, cell_i.valid)

endmodule
