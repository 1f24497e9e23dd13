// Correlator: branch array, grouped dump into the coherent banks and the reader
// that feeds the FFT. A pass claims a slot before its first sample and marks it
// full after its last dump, and the reader releases it once the FFT has taken
// every frame. Slots move strictly in order, so four counters describe them.
// sat_o is set once the requantizer has clamped an entry written to the banks
// since the job start, and cleared at a job start or abort.

`include "mrj_assert.svh"

module mrj_corr
  import mrj_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  job_desc_t                   job_i,
    input  logic                        job_start_i,
    input  logic                        abort_i,
    output logic                        pass_ready_o,
    input  logic                        pass_valid_i,
    input  pass_cmd_t                   pass_i,
    output logic                        acc_ready_o,
    input  mix_t                        mix_i,
    input  logic      [NumBranches-1:0] replica_i,
    output logic                        dump_done_o,
    input  logic                        rd_cmd_valid_i,
    output logic                        rd_cmd_ready_o,
    input  slot_cmd_t                   rd_cmd_i,
    output logic                        fft_valid_o,
    input  logic                        fft_ready_i,
    output fft_in_t                     fft_o,
    output logic                        sat_o,
    output logic                        idle_o
);

  localparam int unsigned EntryW = 2 * CohW;
  localparam int unsigned BankWordW = 2 * EntryW;
  localparam int unsigned BankWordAW = BankAddrW - 1;
  localparam int unsigned SlotCountW = 2;
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned CmdCountW = $clog2(CmdDepth + 1);
  localparam int unsigned TwoSlotMaxSegs = 32;
  localparam int unsigned SegIdxW = SegCountW - 1;

  logic restart;
  logic two_slots;
  logic [SlotCountW-1:0] slot_limit;

  assign restart    = job_start_i || abort_i;
  assign two_slots  = (32'(job_i.seg_count) <= TwoSlotMaxSegs);
  assign slot_limit = two_slots ? SlotCountW'(2) : SlotCountW'(1);

  // Pass and slot state
  logic pass_d, pass_q;
  logic claimed_d, claimed_q;
  logic write_slot_d, write_slot_q;
  logic [SegIdxW-1:0] seg_d, seg_q;
  logic last_seg_d, last_seg_q;
  logic [SlotCountW-1:0] claim_count_d, claim_count_q;
  logic [SlotCountW-1:0] full_count_d, full_count_q;
  logic [SlotCountW-1:0] read_count_d, read_count_q;
  logic [SlotCountW-1:0] release_count_d, release_count_q;
  logic [CmdCountW-1:0] cmd_count_d, cmd_count_q;
  logic [SlotCountW-1:0] occupancy;

  logic seg_end;
  logic claim;
  logic cmd_fire;
  logic read_start;
  logic dump_done;
  logic dump_busy;
  logic fetch_busy;
  logic read_release;
  logic reader_idle;

  assign occupancy  = claim_count_q - release_count_q;
  assign seg_end    = mix_i.valid && mix_i.seg_last && claimed_q;
  assign claim      = pass_q && !claimed_q && (occupancy < slot_limit);
  assign cmd_fire   = rd_cmd_valid_i && rd_cmd_ready_o;
  assign read_start = !fetch_busy && (cmd_count_q != '0) && (full_count_q != read_count_q);

  always_comb begin
    pass_d          = pass_q;
    claimed_d       = claimed_q;
    write_slot_d    = write_slot_q;
    seg_d           = seg_q;
    last_seg_d      = last_seg_q;
    claim_count_d   = claim_count_q;
    full_count_d    = full_count_q;
    read_count_d    = read_count_q;
    release_count_d = release_count_q;
    cmd_count_d     = cmd_count_q;

    if (pass_valid_i) begin
      pass_d = 1'b1;
      seg_d  = '0;
    end

    if (claim) begin
      claimed_d     = 1'b1;
      write_slot_d  = claim_count_q[0] && two_slots;
      claim_count_d = claim_count_q + SlotCountW'(1);
    end

    if (seg_end) begin
      last_seg_d = mix_i.pass_last;
    end

    if (dump_done) begin
      seg_d = seg_q + SegIdxW'(1);
      if (last_seg_q) begin
        pass_d       = 1'b0;
        claimed_d    = 1'b0;
        full_count_d = full_count_q + SlotCountW'(1);
      end
    end

    // Read commands
    if (read_start) begin
      read_count_d = read_count_q + SlotCountW'(1);
    end
    if (cmd_fire && !read_start) begin
      cmd_count_d = cmd_count_q + CmdCountW'(1);
    end else if (read_start && !cmd_fire) begin
      cmd_count_d = cmd_count_q - CmdCountW'(1);
    end
    if (read_release) begin
      release_count_d = release_count_q + SlotCountW'(1);
    end

    // A job start keeps a read command taken in the same cycle, an abort drops it
    if (restart) begin
      pass_d          = 1'b0;
      claimed_d       = 1'b0;
      claim_count_d   = '0;
      full_count_d    = '0;
      read_count_d    = '0;
      release_count_d = '0;
      cmd_count_d     = (cmd_fire && !abort_i) ? CmdCountW'(1) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q          <= 1'b0;
      claimed_q       <= 1'b0;
      write_slot_q    <= 1'b0;
      seg_q           <= '0;
      last_seg_q      <= 1'b0;
      claim_count_q   <= '0;
      full_count_q    <= '0;
      read_count_q    <= '0;
      release_count_q <= '0;
      cmd_count_q     <= '0;
    end else begin
      pass_q          <= pass_d;
      claimed_q       <= claimed_d;
      write_slot_q    <= write_slot_d;
      seg_q           <= seg_d;
      last_seg_q      <= last_seg_d;
      claim_count_q   <= claim_count_d;
      full_count_q    <= full_count_d;
      read_count_q    <= read_count_d;
      release_count_q <= release_count_d;
      cmd_count_q     <= cmd_count_d;
    end
  end

  assign pass_ready_o   = !pass_q;
  assign acc_ready_o    = claimed_q && !dump_busy;
  assign rd_cmd_ready_o = (cmd_count_q < CmdCountW'(CmdDepth));

  // Branch array and dump
  logic                                 shift;
  logic [  NumLanes-1:0][     AccW-1:0] row0_re;
  logic [  NumLanes-1:0][     AccW-1:0] row0_im;
  logic                                 wr_en;
  logic [  NumBanks-1:0][BankAddrW-1:0] wr_addr;
  logic [  NumBanks-1:0][   EntryW-1:0] wr_data;
  logic                                 rd_en;
  logic [BankWordAW-1:0]                rd_word;
  logic [  NumBanks-1:0][BankWordW-1:0] rd_data;

  mrj_corr_array u_array (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .shift_i  (shift),
      .replica_i(replica_i),
      .mix_re_i (mix_i.i),
      .mix_im_i (mix_i.q),
      .row0_re_o(row0_re),
      .row0_im_o(row0_im)
  );

  mrj_corr_dump u_dump (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .restart_i  (restart),
      .start_i    (seg_end),
      .seg_i      (seg_q),
      .slot_i     (write_slot_q),
      .coh_shift_i(job_i.coh_shift),
      .stall_i    (rd_en),
      .row0_re_i  (row0_re),
      .row0_im_i  (row0_im),
      .shift_o    (shift),
      .wr_en_o    (wr_en),
      .wr_addr_o  (wr_addr),
      .wr_data_o  (wr_data),
      .done_o     (dump_done),
      .busy_o     (dump_busy),
      .sat_o      (sat_o)
  );

  assign dump_done_o = dump_done;

  mrj_corr_banks u_banks (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_word_i(rd_word),
      .rd_data_o(rd_data)
  );

  // Reader
  mrj_corr_reader u_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (restart),
      .seg_count_i (job_i.seg_count),
      .fft_size_i  (job_i.fft_size),
      .start_i     (read_start),
      .slot_i      (read_count_q[0] && two_slots),
      .fetch_busy_o(fetch_busy),
      .rd_en_o     (rd_en),
      .rd_word_o   (rd_word),
      .rd_data_i   (rd_data),
      .fft_valid_o (fft_valid_o),
      .fft_ready_i (fft_ready_i),
      .fft_o       (fft_o),
      .release_o   (read_release),
      .idle_o      (reader_idle)
  );

  assign idle_o = !pass_q && !dump_busy && !dump_done && (occupancy == '0) &&
                  (cmd_count_q == '0) && reader_idle;

  // The pass command and the job fields outside the coherent path are not used here
  logic unused_inputs;

  assign unused_inputs = ^{pass_i, rd_cmd_i, job_i};

  `MRJ_ASSERT(PassWhenReady, pass_valid_i |-> pass_ready_o)
  `MRJ_ASSERT(NoPassAtRestart, restart |-> !pass_valid_i)
  `MRJ_ASSERT(MixZeroWhenIdle, !mix_i.valid |-> mix_i.i == '0 && mix_i.q == '0)
  `MRJ_ASSERT(MixOnlyWhenClaimed, mix_i.valid && !$past(restart) |-> claimed_q && !dump_busy)
  `MRJ_ASSERT(SegmentInRange, seg_end |-> SegCountW'(seg_q) < job_i.seg_count)
  `MRJ_ASSERT(LastSegmentIsLast,
              seg_end |-> mix_i.pass_last == (SegCountW'(seg_q) == job_i.seg_count - 1))
  `MRJ_ASSERT(SlotsWithinLimit, occupancy <= slot_limit)
  `MRJ_ASSERT(FullNotAheadOfClaim, SlotCountW'(full_count_q - release_count_q) <= occupancy)
  `MRJ_ASSERT(
      ReadNotAheadOfFull,
      SlotCountW'(read_count_q - release_count_q) <= SlotCountW'(full_count_q - release_count_q))
  `MRJ_ASSERT(CommandsWithinDepth, cmd_count_q <= CmdCountW'(CmdDepth))
  `MRJ_ASSERT(DumpDoneInPass, dump_done |-> pass_q)
  `MRJ_ASSERT_KNOWN(MixValidKnown, mix_i.valid)
  `MRJ_ASSERT_KNOWN(AccReadyKnown, acc_ready_o)
  `MRJ_ASSERT_KNOWN(IdleKnown, idle_o)

endmodule
