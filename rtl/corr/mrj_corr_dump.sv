// Dump sequencer. After a segment the chain shifts one row a cycle, row 0 is
// requantized into a register, and the next cycle writes the eight lanes,
// rotated by the segment index, into the banks. The whole dump stalls on any
// cycle the reader takes the banks, and a restart shifts with writes off. A
// sticky flag records a clamp of the requantizer in any entry written since the
// last restart.

`include "mrj_assert.svh"

module mrj_corr_dump
  import mrj_pkg::*;
#(
    localparam int unsigned RowIdxW = (NumRows > 1) ? $clog2(NumRows) : 1,
    localparam int unsigned EntryW  = 2 * CohW,
    localparam int unsigned LaneW   = $clog2(NumLanes),
    localparam int unsigned SegIdxW = SegCountW - 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               restart_i,
    input  logic                               start_i,
    input  logic [ SegIdxW-1:0]                seg_i,
    input  logic                               slot_i,
    input  logic [         3:0]                coh_shift_i,
    input  logic                               stall_i,
    input  logic [NumLanes-1:0][     AccW-1:0] row0_re_i,
    input  logic [NumLanes-1:0][     AccW-1:0] row0_im_i,
    output logic                               shift_o,
    output logic                               wr_en_o,
    output logic [NumBanks-1:0][BankAddrW-1:0] wr_addr_o,
    output logic [NumBanks-1:0][   EntryW-1:0] wr_data_o,
    output logic                               done_o,
    output logic                               busy_o,
    output logic                               sat_o
);

  localparam logic [RowIdxW-1:0] LastRow = RowIdxW'(NumRows - 1);
  localparam int unsigned RoundW = AccW + 1;

  logic dump_d, dump_q;
  logic flush_d, flush_q;
  logic [RowIdxW-1:0] row_d, row_q;
  logic [SegIdxW-1:0] seg_q;
  logic               slot_q;
  logic               advance;
  logic               last_row;
  logic done_d, done_q;

  logic stage_valid_d, stage_valid_q;
  logic                            stage_last_q;
  logic [ RowIdxW-1:0]             stage_row_q;
  logic [NumLanes-1:0][EntryW-1:0] stage_data_q;
  logic [NumLanes-1:0][EntryW-1:0] requant;
  logic [NumLanes-1:0][       1:0] requant_clamp;
  logic [NumLanes-1:0]             stage_clamp_q;
  logic sat_d, sat_q;

  assign advance  = !stall_i;
  assign last_row = (row_q == LastRow);
  assign shift_o  = flush_q || (dump_q && advance);

  // Shift control
  always_comb begin
    dump_d  = dump_q;
    flush_d = flush_q;
    row_d   = row_q;

    if (shift_o) begin
      row_d = last_row ? '0 : row_q + RowIdxW'(1);
      if (last_row) begin
        dump_d  = 1'b0;
        flush_d = 1'b0;
      end
    end

    if (start_i) begin
      dump_d = 1'b1;
    end

    if (restart_i) begin
      dump_d  = 1'b0;
      flush_d = 1'b1;
      row_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_q  <= 1'b0;
      flush_q <= 1'b0;
      row_q   <= '0;
      seg_q   <= '0;
      slot_q  <= 1'b0;
    end else begin
      dump_q  <= dump_d;
      flush_q <= flush_d;
      row_q   <= row_d;
      if (start_i) begin
        seg_q  <= seg_i;
        slot_q <= slot_i;
      end
    end
  end

  // Requantizer constants
  // We register the shift and its rounding constant to keep the descriptor
  // decode out of the requantizer path. The job holds its shift from the start,
  // long before the first dump.
  logic [3:0] coh_shift_q;
  logic signed [RoundW-1:0] round_d, round_q;

  assign round_d = (coh_shift_i == '0) ? '0 : RoundW'(1) << (coh_shift_i - 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_shift_q <= '0;
      round_q     <= '0;
    end else begin
      coh_shift_q <= coh_shift_i;
      round_q     <= round_d;
    end
  end

  // Requantizers on row 0
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_requant
    mrj_corr_requant u_requant_re (
        .acc_i  (row0_re_i[lane]),
        .shift_i(coh_shift_q),
        .round_i(round_q),
        .coh_o  (requant[lane][EntryW-1:CohW]),
        .clamp_o(requant_clamp[lane][1])
    );

    mrj_corr_requant u_requant_im (
        .acc_i  (row0_im_i[lane]),
        .shift_i(coh_shift_q),
        .round_i(round_q),
        .coh_o  (requant[lane][CohW-1:0]),
        .clamp_o(requant_clamp[lane][0])
    );
  end

  // Write stage
  always_comb begin
    stage_valid_d = stage_valid_q;
    if (advance) begin
      stage_valid_d = dump_q;
    end
    if (restart_i) begin
      stage_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_last_q  <= 1'b0;
      stage_row_q   <= '0;
      stage_clamp_q <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
      if (advance) begin
        stage_last_q <= last_row;
        stage_row_q  <= row_q;
      end
      // One flag a lane keeps the OR of all lanes out of the requantizer path
      if (advance && dump_q) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          stage_clamp_q[lane] <= |requant_clamp[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && dump_q) begin
      stage_data_q <= requant;
    end
  end

  // Bank rotation: entry (j, i) goes to bank (j + i) mod 8
  logic [2:0] slot_offset;

  assign slot_offset = {slot_q, 2'b00} + 3'(seg_q[5:3]);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [  LaneW-1:0] lane;
    logic [BranchW-1:0] branch;

    assign lane = LaneW'(bank) - seg_q[LaneW-1:0];
    assign branch = BranchW'({stage_row_q, lane});
    assign wr_addr_o[bank] = {branch, slot_offset};
    assign wr_data_o[bank] = stage_data_q[lane];
  end

  assign wr_en_o = stage_valid_q && advance;

  assign done_d  = wr_en_o && stage_last_q && !restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= done_d;
    end
  end

  assign done_o = done_q;
  assign busy_o = dump_q || flush_q || stage_valid_q;

  // Saturation: only entries that reach the banks count, so the flush after a
  // restart, which writes nothing, sets no flag. A restart clears it.
  always_comb begin
    sat_d = sat_q || (wr_en_o && |stage_clamp_q);
    if (restart_i) begin
      sat_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= sat_d;
    end
  end

  assign sat_o = sat_q;

  `MRJ_ASSERT(StartWhenIdle, start_i |-> !dump_q && !flush_q && !stage_valid_q)
  `MRJ_ASSERT(DumpFlushExclusive, !(dump_q && flush_q))
  `MRJ_ASSERT(SlotOffsetFits, dump_q |-> (32'(seg_q) >> 3) + 32'(slot_q) * 4 < 8)
  `MRJ_ASSERT(ShiftHeldInDump, dump_q && !restart_i |-> coh_shift_q == coh_shift_i)
  `MRJ_ASSERT_KNOWN(StallKnown, stall_i)
  `MRJ_ASSERT_KNOWN(WriteKnown, wr_en_o)
  `MRJ_ASSERT_KNOWN(SatKnown, sat_o)

endmodule
