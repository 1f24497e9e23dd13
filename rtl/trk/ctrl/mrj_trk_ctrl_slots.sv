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

  // Slot settings of every channel, copied at its start. The configuration
  // cannot change while the channel is active, so the copy stays right.
  logic [NumChannels-1:0][MemSlotW-1:0] mem_slot_q;
  logic [NumChannels-1:0][SecSlotW-1:0] sec_slot_q;
  logic [NumChannels-1:0] uses_mem_q;
  logic [NumChannels-1:0] uses_sec_q;
  logic [NumChannels-1:0] uses_weil_q;
  logic [NumChannels-1:0] weil_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uses_mem_q  <= '0;
      uses_sec_q  <= '0;
      uses_weil_q <= '0;
    end else if (commit_i) begin
      uses_mem_q[start_i.channel]  <= start_i.cfg.code_src == TRK_CODE_MEMORY;
      uses_sec_q[start_i.channel]  <= start_i.cfg.sec_len != '0;
      uses_weil_q[start_i.channel] <= start_i.cfg.code_src == TRK_CODE_WEIL;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      mem_slot_q[start_i.channel]   <= start_i.cfg.mem_slot;
      sec_slot_q[start_i.channel]   <= start_i.cfg.sec_slot;
      weil_table_q[start_i.channel] <= start_i.cfg.weil_table;
    end
  end

  // In use, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_used_o   <= '0;
      sec_used_o   <= '0;
      table_used_o <= '0;
    end else begin
      mem_used_o   <= '0;
      sec_used_o   <= '0;
      table_used_o <= '0;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (active_i[channel] && uses_mem_q[channel]) begin
          mem_used_o[mem_slot_q[channel]] <= 1'b1;
        end
        if (active_i[channel] && uses_sec_q[channel]) begin
          sec_used_o[sec_slot_q[channel]] <= 1'b1;
        end
        if (active_i[channel] && uses_weil_q[channel]) begin
          table_used_o[weil_table_q[channel]] <= 1'b1;
        end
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
