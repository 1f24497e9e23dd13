// Code slots and residue tables in use by active channels

`include "mrj_assert.svh"

module mrj_trk_ctrl_slots
  import mrj_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                commit_i,
    input  trk_chan_start_t                     start_i,
    input  logic            [  NumChannels-1:0] active_i,
    output logic            [     MemSlots-1:0] mem_used_o,
    output logic            [     SecSlots-1:0] sec_used_o,
    output logic            [ResidueTables-1:0] table_used_o
);

  // Shared code resources of every channel, copied at its start. The
  // configuration cannot change while the channel is active, so the copy stays
  // right. A memory code is kept as {1, slot}, a Weil code with bit 1 set and
  // the table in bit 0, an LFSR code as zero, and a secondary code as {1, slot}.
  localparam int unsigned CodeW = MemSlotW + 1;
  localparam int unsigned SecW = SecSlotW + 1;
  localparam int unsigned WeilBit = 1;

  logic [NumChannels-1:0][CodeW-1:0] code_q;
  logic [NumChannels-1:0][SecW-1:0] sec_q;
  logic [CodeW-1:0] code_d;

  always_comb begin
    code_d = '0;
    if (start_i.cfg.code_src == TRK_CODE_MEMORY) begin
      code_d = {1'b1, start_i.cfg.mem_slot};
    end else if (start_i.cfg.code_src == TRK_CODE_WEIL) begin
      code_d[WeilBit] = 1'b1;
      code_d[0] = start_i.cfg.weil_table;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
      sec_q  <= '0;
    end else if (commit_i) begin
      code_q[start_i.channel] <= code_d;
      sec_q[start_i.channel]  <= {start_i.cfg.sec_len != '0, start_i.cfg.sec_slot};
    end
  end

  // In use, decoded in the cycle rather than registered. Seq shows the stop
  // of an armed channel a cycle late already, and a register here would still
  // refuse a write to its slot in the first access after the stop.
  always_comb begin
    mem_used_o   = '0;
    sec_used_o   = '0;
    table_used_o = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (active_i[channel] && code_q[channel][MemSlotW]) begin
        mem_used_o[code_q[channel][MemSlotW-1:0]] = 1'b1;
      end
      if (active_i[channel] && !code_q[channel][MemSlotW] && code_q[channel][WeilBit]) begin
        table_used_o[code_q[channel][0]] = 1'b1;
      end
      if (active_i[channel] && sec_q[channel][SecSlotW]) begin
        sec_used_o[sec_q[channel][SecSlotW-1:0]] = 1'b1;
      end
    end
  end

  // Run tag, not needed here
  logic [RunTagW-1:0] unused_tag;
  assign unused_tag = start_i.tag;

  `MRJ_ASSERT_KNOWN(CommitKnown, commit_i)
  `MRJ_ASSERT(CommitChannelInRange, commit_i |-> 32'(start_i.channel) < NumChannels)
  `MRJ_COVER(SlotInUse, mem_used_o != '0)
  `MRJ_COVER(TableInUse, table_used_o != '0)

endmodule
