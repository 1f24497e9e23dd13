// Noncoherent accumulation harness: every word written to the noncoherent RAM
// is the value last written to that word plus the new power of its two cells,
// clamped, or the new power alone on the first pass. The FFT side may send any
// branch and word in any order, so repeated and back-to-back words are covered.
// One watched word, chosen freely, is shadowed from the RAM writes. The flush
// after an abort is checked as well.

`include "mrj_formal.svh"

module mrj_formal_noncoh
  import mrj_pkg::*;
#(
    localparam int unsigned WordSelW = FftPosW - 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       job_start_i,
    input logic                       abort_i,
    input job_desc_t                  job_next_i,
    input logic                       blk_valid_i,
    input blk_cmd_t                   blk_i,
    input logic                       in_valid_i,
    input logic        [ BranchW-1:0] in_branch_i,
    input logic        [WordSelW-1:0] in_word_i,
    input logic signed [    FftW-1:0] in_re_i,
    input logic signed [    FftW-1:0] in_im_i,
    input logic        [ FftExpW-1:0] in_exp_i,
    input logic                       in_pass_last_i,
    input logic                       res_ready_i,
    input logic        [ NcAddrW-1:0] watch_i
);

  localparam int unsigned HalfW = CellW;

  `MRJ_RESET_FIRST

  // Job descriptor, held from the job start, which finds the unit idle
  job_desc_t             job_q;
  job_desc_t             job;
  logic                  idle;
  logic      [FftPosW:0] points;

  assign job    = job_start_i ? job_next_i : job_q;
  assign points = (FftPosW + 1)'(fft_points(job.fft_size));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_start_i) begin
      job_q <= job_next_i;
    end
  end

  `MRJ_ASSUME(StartWhenIdle, !job_start_i || idle)

  // Commands and FFT outputs only for a running job, none after an abort
  logic job_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_on_q <= 1'b0;
    end else if (job_start_i) begin
      job_on_q <= 1'b1;
    end else if (abort_i) begin
      job_on_q <= 1'b0;
    end
  end

  `MRJ_ASSUME(QuietOutsideJob, job_on_q || (!blk_valid_i && !in_valid_i))
  `MRJ_ASSUME(JobFftSize, !job_start_i || job_next_i.fft_size != 2'd3)

  // Watched word, fixed for the whole trace
  logic [NcAddrW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  `MRJ_ASSUME(WatchFixed, formal_first_q || watch_i == watch_q)

  // FFT outputs in pairs: an even cell, then the odd cell of the same word
  logic                    pair_odd_q;
  logic     [ BranchW-1:0] pair_branch_q;
  logic     [WordSelW-1:0] pair_word_q;
  logic     [ FftExpW-1:0] pair_exp_q;
  logic                    in_ready;
  logic                    in_fire;
  fft_out_t                in_cell;

  assign in_fire = in_valid_i && in_ready;

  always_comb begin
    in_cell           = '0;
    in_cell.re        = in_re_i;
    in_cell.im        = in_im_i;
    in_cell.exp       = pair_odd_q ? pair_exp_q : in_exp_i;
    in_cell.branch    = pair_odd_q ? pair_branch_q : in_branch_i;
    in_cell.pos       = pair_odd_q ? {pair_word_q, 1'b1} : {in_word_i, 1'b0};
    in_cell.last      = pair_odd_q && (FftPosW + 1)'(in_cell.pos) == points - 1'b1;
    in_cell.pass_last = in_cell.last && in_pass_last_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_odd_q    <= 1'b0;
      pair_branch_q <= '0;
      pair_word_q   <= '0;
      pair_exp_q    <= '0;
    end else if (abort_i) begin
      pair_odd_q <= 1'b0;
    end else if (in_fire) begin
      pair_odd_q    <= !pair_odd_q;
      pair_branch_q <= in_branch_i;
      pair_word_q   <= in_word_i;
      pair_exp_q    <= in_exp_i;
    end
  end

  `MRJ_ASSUME(WordInFrame, !in_valid_i || (FftPosW + 1)'({in_word_i, 1'b1}) < points)

  // Unit under proof
  logic       blk_ready;
  logic       res_valid;
  nc_result_t res;

  mrj_noncoh u_noncoh (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job),
      .job_start_i(job_start_i),
      .abort_i    (abort_i),
      .blk_valid_i(blk_valid_i),
      .blk_ready_o(blk_ready),
      .blk_i      (blk_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_cell),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready_i),
      .res_o      (res),
      .coh_sat_i  (1'b0),
      .fft_sat_i  (1'b0),
      .idle_o     (idle)
  );

  // Power of each word as it leaves the power stage
  logic               power_valid;
  logic               power_first;
  logic               power_last;
  logic [NcAddrW-1:0] power_addr;
  logic [2*HalfW-1:0] power_word;
  logic               pending_q;
  logic               pending_first_q;
  logic               pending_last_q;
  logic [NcAddrW-1:0] pending_addr_q;
  logic [2*HalfW-1:0] pending_power_q;

  assign power_valid = u_noncoh.u_power.valid_o;
  assign power_first = u_noncoh.u_power.tag_o.first_pass;
  assign power_last  = u_noncoh.u_power.tag_o.last_pass;
  assign power_addr  = {u_noncoh.u_power.tag_o.branch, u_noncoh.u_power.tag_o.word};
  assign power_word  = {u_noncoh.u_power.power_o[1], u_noncoh.u_power.power_o[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= power_valid && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_valid) begin
      pending_first_q <= power_first;
      pending_last_q  <= power_last;
      pending_addr_q  <= power_addr;
      pending_power_q <= power_word;
    end
  end

  // RAM writes
  logic               ram_write;
  logic [NcAddrW-1:0] ram_addr;
  logic [2*HalfW-1:0] ram_wdata;

  assign ram_write = u_noncoh.u_ram.req_i && u_noncoh.u_ram.we_i;
  assign ram_addr  = u_noncoh.u_ram.addr_i;
  assign ram_wdata = u_noncoh.u_ram.wdata_i;

  // Shadow of the watched word, known from its first write on a first pass
  logic [2*HalfW-1:0] shadow_q;
  logic               known_q;
  logic [        3:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      age_q   <= '1;
    end else if (ram_write && ram_addr == watch_q) begin
      known_q <= known_q || pending_first_q;
      age_q   <= 4'd1;
    end else if (age_q != '1) begin
      age_q <= age_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write && ram_addr == watch_q) begin
      shadow_q <= ram_wdata;
    end
  end

  // Expected word: old value plus new power, each half clamped
  logic [2*HalfW-1:0] expected;
  logic               edge_word;
  logic               watched;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [HalfW:0] sum;
      sum = {1'b0, pending_first_q ? HalfW'(0) : shadow_q[half*HalfW+:HalfW]} +
            {1'b0, pending_power_q[half*HalfW+:HalfW]};
      expected[half*HalfW+:HalfW] = sum[HalfW] ? '1 : sum[HalfW-1:0];
    end
  end

  // Bin -N/2 sits in half 1 of word 0 and, on the last pass of a tiled job,
  // may take the smaller value of the previous point instead
  assign edge_word = pending_last_q && (pending_addr_q[WordSelW-1:0] == '0) &&
                     (32'(job.freq_step_bins) == 32'(points));
  assign watched = ram_write && ram_addr == watch_q && (known_q || pending_first_q);

  // One write for every word of the power stage, to the word's own address
  `MRJ_PROVE(WriteEveryWord, !rst_ni || ram_write == pending_q)
  `MRJ_PROVE(WriteAddress, !rst_ni || !ram_write || ram_addr == pending_addr_q)

  // The written word is the accumulated one
  `MRJ_PROVE(WriteLow, !rst_ni || !watched || ram_wdata[HalfW-1:0] == expected[HalfW-1:0])
  `MRJ_PROVE(
      WriteHigh,
      !rst_ni || !watched || (edge_word ? ram_wdata[2*HalfW-1:HalfW] <= expected[2*HalfW-1:HalfW] : ram_wdata[2*HalfW-1:HalfW] == expected[2*HalfW-1:HalfW]))

  // Helper invariant for induction: the RAM holds the shadowed word
  logic [2*HalfW-1:0] ram_word;

  assign ram_word = u_noncoh.u_ram.g_masked.u_ram.g_flops.mem_q[watch_q];

  `MRJ_PROVE(HelperRam, !rst_ni || !known_q || ram_word == shadow_q)

  // After an abort, with no job started since, idle within 64 cycles
  localparam int unsigned IdleLimit = 64;

  logic       flushing_q;
  logic [6:0] flush_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushing_q  <= 1'b0;
      flush_age_q <= '0;
    end else if (job_start_i) begin
      flushing_q <= 1'b0;
    end else if (abort_i) begin
      flushing_q  <= 1'b1;
      flush_age_q <= '0;
    end else if (flushing_q && flush_age_q != '1) begin
      flush_age_q <= flush_age_q + 7'd1;
    end
  end

  // Helper invariants for induction: no job during a flush, which takes a few
  // cycles only
  `MRJ_PROVE(HelperNoJob, !rst_ni || !flushing_q || !job_on_q)
  `MRJ_PROVE(HelperIdle, !rst_ni || !flushing_q || flush_age_q < 7'd4 || idle)
  `MRJ_PROVE(IdleAfterAbort, !rst_ni || !flushing_q || 32'(flush_age_q) + 1 < IdleLimit || idle)

  // A word written two and four cycles after the same word
  `MRJ_REACH(BackToBack, watched && !pending_first_q && age_q == 4'd2)
  `MRJ_REACH(OneApart, watched && !pending_first_q && age_q == 4'd4)
  `MRJ_REACH(Clamped, watched && !pending_first_q && expected[HalfW-1:0] == '1)

  logic unused_outputs;

  assign unused_outputs = ^{blk_ready, res_valid, res};

endmodule
