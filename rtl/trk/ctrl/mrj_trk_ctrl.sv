// APB registers and channel control of the tracking engine
//
// We decode every APB access in its first access cycle. Global registers and
// CH_EVENTS answer at once, and accesses that need a RAM, a unit or the start
// checks hold pready low while a submodule serves them. A start reads the
// channel's configuration, checks it and hands it to the four units before
// the sequencer sees it, and the status streams, measurements and data words
// are kept here for firmware to read.

`include "mrj_assert.svh"

module mrj_trk_ctrl
  import mrj_trk_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               psel_i,
    input  logic                                               penable_i,
    input  logic                                               pwrite_i,
    input  logic              [     ApbAddrW-1:0]              paddr_i,
    input  logic              [     ApbDataW-1:0]              pwdata_i,
    input  logic              [              3:0]              pstrb_i,
    input  logic              [              2:0]              pprot_i,
    output logic                                               pready_o,
    output logic              [     ApbDataW-1:0]              prdata_o,
    output logic                                               pslverr_o,
    output logic                                               irq_o,
    output trk_rate_e                                          rate_o,
    output logic              [   TicPeriodW-1:0]              tic_period_o,
    output logic                                               rate_write_o,
    output logic                                               tic_write_o,
    input  logic              [ SampleCountW-1:0]              sample_count_i,
    input  logic              [ SampleCountW-1:0]              block_count_i,
    input  trk_block_t                                         block_i,
    output logic              [       StampW-1:0]              cycle_o,
    output trk_profile_t      [  NumProfiles-1:0]              profiles_o,
    output trk_lock_cfg_t                                      lock_cfg_o,
    output logic                                               start_valid_o,
    output trk_start_t                                         start_o,
    output logic                                               stop_valid_o,
    output logic              [     ChannelW-1:0]              stop_channel_o,
    input  trk_chan_state_e   [  NumChannels-1:0]              state_i,
    input  logic              [  NumChannels-1:0][RunTagW-1:0] tags_i,
    input  logic              [  NumChannels-1:0]              start_late_i,
    input  logic              [  NumChannels-1:0]              stopped_i,
    input  logic                                               block_done_valid_i,
    input  trk_block_done_t                                    block_done_i,
    input  logic                                               sample_overrun_i,
    output trk_chan_start_t                                    chan_start_o,
    output logic                                               codegen_start_valid_o,
    input  logic                                               codegen_start_ready_i,
    output logic                                               corr_start_valid_o,
    input  logic                                               corr_start_ready_i,
    output logic                                               sync_start_valid_o,
    input  logic                                               sync_start_ready_i,
    output logic                                               loops_start_valid_o,
    input  logic                                               loops_start_ready_i,
    input  logic                                               seek_busy_i,
    input  logic                                               corr_status_valid_i,
    output logic                                               corr_status_ready_o,
    input  trk_corr_status_t                                   corr_status_i,
    input  logic                                               sync_status_valid_i,
    output logic                                               sync_status_ready_o,
    input  trk_sync_status_t                                   sync_status_i,
    input  logic                                               loop_status_valid_i,
    output logic                                               loop_status_ready_o,
    input  trk_loop_status_t                                   loop_status_i,
    input  logic                                               data_valid_i,
    input  trk_data_word_t                                     data_i,
    input  logic                                               meas_valid_i,
    input  logic              [     ChannelW-1:0]              meas_channel_i,
    input  trk_meas_t                                          meas_i,
    input  logic                                               update_time_valid_i,
    input  logic              [       StampW-1:0]              update_time_i,
    output logic                                               code_valid_o,
    input  logic                                               code_ready_i,
    output trk_code_access_t                                   code_o,
    input  logic                                               code_rvalid_i,
    input  logic              [     ApbDataW-1:0]              code_rdata_i,
    output logic                                               sec_valid_o,
    input  logic                                               sec_ready_i,
    output trk_code_access_t                                   sec_o,
    input  logic                                               sec_rvalid_i,
    input  logic              [     ApbDataW-1:0]              sec_rdata_i,
    output logic                                               table_build_valid_o,
    input  logic                                               table_build_ready_i,
    output trk_table_build_t                                   table_build_o,
    input  trk_table_status_t [ResidueTables-1:0]              table_status_i
);


  localparam int unsigned CfgWords = 19;
  localparam int unsigned CfgWordW = $clog2(CfgWords);
  localparam int unsigned StatWordW = 5;
  localparam int unsigned CoefsPerProfile = 7;
  localparam int unsigned CoefW = CoefMantW + CoefShiftW;
  localparam int unsigned VisitMaxW = 12;
  localparam int unsigned OverflowW = 16;
  localparam int unsigned RecentCycles = 4;
  localparam int unsigned LevelW = $clog2(DataFifoDepth) + 1;
  localparam int unsigned NumIrq = 8;

  // Global register offsets, in words
  localparam logic [5:0] RegId = 6'h00;
  localparam logic [5:0] RegBuild = 6'h01;
  localparam logic [5:0] RegCtrl = 6'h02;
  localparam logic [5:0] RegChCmd = 6'h03;
  localparam logic [5:0] RegStatus = 6'h04;
  localparam logic [5:0] RegIrqStatus = 6'h05;
  localparam logic [5:0] RegIrqEnable = 6'h06;
  localparam logic [5:0] RegErrCode = 6'h07;
  localparam logic [5:0] RegRate = 6'h08;
  localparam logic [5:0] RegSampleCount = 6'h09;
  localparam logic [5:0] RegBlockCount = 6'h0A;
  localparam logic [5:0] RegTicPeriod = 6'h0B;
  localparam logic [5:0] RegTicCount = 6'h0C;
  localparam logic [5:0] RegTicSample = 6'h0D;
  localparam logic [5:0] RegEventMask = 6'h0E;
  localparam logic [5:0] RegEventSum0 = 6'h0F;
  localparam logic [5:0] RegEventSum1 = 6'h10;
  localparam logic [5:0] RegActive0 = 6'h11;
  localparam logic [5:0] RegActive1 = 6'h12;
  localparam logic [5:0] RegDataOverflow = 6'h13;
  localparam logic [5:0] RegVisitMax = 6'h14;
  localparam logic [5:0] RegUpdateMax = 6'h15;
  localparam logic [5:0] RegLockCfg = 6'h16;
  localparam logic [5:0] RegLockThresh = 6'h17;
  localparam logic [5:0] RegCn0Thresh = 6'h18;
  localparam logic [5:0] RegTableBuild = 6'h1C;
  localparam logic [5:0] RegTable0 = 6'h1D;
  localparam logic [5:0] RegTable1 = 6'h1E;
  localparam logic [5:0] RegDataInfo = 6'h20;
  localparam logic [5:0] RegDataEpoch = 6'h21;
  localparam logic [5:0] RegDataWord = 6'h22;

  // Channel status window offsets, in words
  localparam logic [StatWordW-1:0] StatStatus = 5'd0;
  localparam logic [StatWordW-1:0] StatEvents = 5'd1;
  localparam logic [StatWordW-1:0] StatOverruns = 5'd4;
  localparam logic [StatWordW-1:0] StatMeasFirst = 5'd8;
  localparam logic [StatWordW-1:0] StatMeasLast = 5'd16;

  typedef enum logic [2:0] {
    OP_CFG,
    OP_START,
    OP_STATUS,
    OP_MEAS,
    OP_CODE,
    OP_SEC,
    OP_BUILD
  } op_e;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  // Ready only once the internal reset has released
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Channels as the checks see them. The sequencer shows a start two cycles
  // after the access completes, so we hold the started channel active with
  // its new tag from the commit until the sequencer's own state has caught up.
  logic [$clog2(RecentCycles+1)-1:0] recent_q;
  logic [ChannelW-1:0] recent_channel_q;
  logic [RunTagW-1:0] recent_tag_q;
  logic [NumChannels-1:0] active;
  logic [NumChannels-1:0][RunTagW-1:0] tags;
  logic any_active;
  logic commit;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      logic recent;
      recent = recent_q != '0 && recent_channel_q == ChannelW'(channel);
      active[channel] = state_i[channel] != CH_STOPPED || recent;
      tags[channel] = recent ? recent_tag_q : tags_i[channel];
    end
  end

  assign any_active = active != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q         <= '0;
      recent_channel_q <= '0;
      recent_tag_q     <= '0;
    end else if (commit) begin
      recent_q         <= ($clog2(RecentCycles + 1))'(RecentCycles);
      recent_channel_q <= chan_start_o.channel;
      recent_tag_q     <= chan_start_o.tag;
    end else if (recent_q != '0) begin
      recent_q <= recent_q - 1'b1;
    end
  end

  // Slots and tables in use
  logic [MemSlots-1:0] mem_used;
  logic [SecSlots-1:0] sec_used;
  logic [ResidueTables-1:0] table_used;

  mrj_trk_ctrl_slots u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .commit_i    (commit),
      .start_i     (chan_start_o),
      .active_i    (active),
      .mem_used_o  (mem_used),
      .sec_used_o  (sec_used),
      .table_used_o(table_used)
  );

  // Address decode
  logic access;
  logic [5:0] reg_word;
  logic [2:0] coef_index;
  logic [1:0] profile_index;
  logic [5:0] window_channel;
  logic [StatWordW-1:0] window_word;
  logic [ChannelW-1:0] channel;
  logic in_global;
  logic in_profile;
  logic in_cfg;
  logic in_stat;
  logic in_mem;
  logic in_sec;
  logic in_residue;
  logic channel_ok;
  logic all_strobes;
  logic [ApbDataW-1:0] strb_mask;

  assign access = psel_i && penable_i;
  assign reg_word = paddr_i[7:2];
  assign coef_index = paddr_i[4:2];
  assign profile_index = paddr_i[6:5];
  assign window_channel = paddr_i[12:7];
  assign window_word = paddr_i[6:2];
  assign channel = ChannelW'(window_channel);
  assign in_global = paddr_i[15:8] == 8'h00;
  assign in_profile = paddr_i[15:7] == 9'h002;
  assign in_cfg = paddr_i[15:13] == 3'b001;
  assign in_stat = paddr_i[15:13] == 3'b010;
  assign in_mem = paddr_i[15:13] == 3'b100;
  assign in_sec = paddr_i[15:11] == 5'b10100;
  assign in_residue = paddr_i[15:12] == 4'b1100;
  assign channel_ok = 32'(window_channel) < NumChannels;
  assign all_strobes = pstrb_i == 4'hF;

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strb_mask[8*byte_index+:8] = {8{pstrb_i[byte_index]}};
    end
  end

  // Registers
  trk_rate_e rate_q;
  logic [TicPeriodW-1:0] tic_period_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  trk_err_e err_code_q;
  logic [NumEvents-1:0] event_mask_q;
  logic [SampleCountW-1:0] tic_count;
  logic [SampleCountW-1:0] tic_sample;
  logic [OverflowW-1:0] overflow;
  logic [VisitMaxW-1:0] visit_max;
  logic [StampW-1:0] update_max;
  logic [15:0] lock_cfg_q;
  logic [31:0] lock_thresh_q;
  logic [Cn0W-1:0] cn0_thresh_q;
  logic [NumProfiles-1:0][CoefsPerProfile-1:0][CoefW-1:0] coefs_q;
  logic [StampW-1:0] cycle;

  // Values a write would leave, strobes applied
  logic [15:0] merged;
  logic [15:0] current;

  assign merged = (current & ~strb_mask[15:0]) | (pwdata_i[15:0] & strb_mask[15:0]);

  always_comb begin
    current = '0;
    unique case (reg_word)
      RegRate:    current = 16'(rate_q);
      RegLockCfg: current = lock_cfg_q;
      default:    ;
    endcase
  end

  // Coefficient read, selected without an index that could pass the array
  logic [CoefW-1:0] coef_read;

  always_comb begin
    coef_read = '0;
    for (int coef = 0; coef < CoefsPerProfile; coef++) begin
      if (coef_index == 3'(coef)) begin
        coef_read = coefs_q[profile_index][coef];
      end
    end
  end

  // Read values of the registers that answer at once
  logic [NumChannels-1:0] event_sum;
  trk_events_t [NumChannels-1:0] events;
  logic [63:0] event_sum_wide;
  logic [63:0] active_wide;
  logic [NumIrq-1:0] irq_bits;
  logic [LevelW-1:0] fifo_level;
  logic fifo_empty;
  trk_data_word_t fifo_head;
  logic [ApbDataW-1:0] global_rdata;
  logic global_mapped;
  logic global_read_only;

  always_comb begin
    for (int index = 0; index < NumChannels; index++) begin
      event_sum[index] = (events[index] & event_mask_q) != '0;
    end
  end

  assign event_sum_wide = 64'(event_sum);
  assign active_wide = 64'(active);

  always_comb begin
    irq_bits = irq_status_q;
    irq_bits[IRQ_CHANNEL] = event_sum != '0;
  end

  always_comb begin
    global_rdata     = '0;
    global_mapped    = 1'b1;
    global_read_only = 1'b1;
    unique case (reg_word)
      RegId:                            global_rdata = IdValue;
      RegBuild: begin
        global_rdata = {8'(SecSlots), 8'(MemSlots), 8'(NumLanes), 8'(NumChannels)};
      end
      RegCtrl, RegChCmd, RegTableBuild: global_read_only = 1'b0;
      RegStatus: begin
        global_rdata[LevelW-1:0] = fifo_level;
        global_rdata[8]          = table_status_i[0].building;
        global_rdata[9]          = table_status_i[1].building;
        global_rdata[10]         = table_status_i[0].valid;
        global_rdata[11]         = table_status_i[1].valid;
        global_rdata[12]         = any_active;
        global_rdata[13]         = seek_busy_i;
      end
      RegIrqStatus: begin
        global_rdata     = 32'(irq_bits);
        global_read_only = 1'b0;
      end
      RegIrqEnable: begin
        global_rdata     = 32'(irq_enable_q);
        global_read_only = 1'b0;
      end
      RegErrCode:                       global_rdata = 32'(err_code_q);
      RegRate: begin
        global_rdata     = 32'(rate_q);
        global_read_only = 1'b0;
      end
      RegSampleCount:                   global_rdata = sample_count_i;
      RegBlockCount:                    global_rdata = block_count_i;
      RegTicPeriod: begin
        global_rdata     = 32'(tic_period_q);
        global_read_only = 1'b0;
      end
      RegTicCount:                      global_rdata = tic_count;
      RegTicSample:                     global_rdata = tic_sample;
      RegEventMask: begin
        global_rdata     = 32'(event_mask_q);
        global_read_only = 1'b0;
      end
      RegEventSum0:                     global_rdata = event_sum_wide[31:0];
      RegEventSum1:                     global_rdata = event_sum_wide[63:32];
      RegActive0:                       global_rdata = active_wide[31:0];
      RegActive1:                       global_rdata = active_wide[63:32];
      RegDataOverflow:                  global_rdata = 32'(overflow);
      RegVisitMax: begin
        global_rdata     = 32'(visit_max);
        global_read_only = 1'b0;
      end
      RegUpdateMax: begin
        global_rdata     = 32'(update_max);
        global_read_only = 1'b0;
      end
      RegLockCfg: begin
        global_rdata     = 32'(lock_cfg_q);
        global_read_only = 1'b0;
      end
      RegLockThresh: begin
        global_rdata     = lock_thresh_q;
        global_read_only = 1'b0;
      end
      RegCn0Thresh: begin
        global_rdata     = 32'(cn0_thresh_q);
        global_read_only = 1'b0;
      end
      RegTable0: begin
        global_rdata = {
          table_status_i[0].valid, table_status_i[0].building, 16'h0, table_status_i[0].prime
        };
      end
      RegTable1: begin
        global_rdata = {
          table_status_i[1].valid, table_status_i[1].building, 16'h0, table_status_i[1].prime
        };
      end
      RegDataInfo: begin
        global_rdata[31]  = !fifo_empty;
        global_rdata[7:0] = 8'(fifo_head.channel);
        global_rdata[9:8] = fifo_head.tag;
      end
      RegDataEpoch:                     global_rdata = fifo_head.epoch;
      RegDataWord:                      global_rdata = fifo_head.bits;
      default:                          global_mapped = 1'b0;
    endcase
  end

  // Decisions on the first cycle of an access
  logic [ChannelW-1:0] cmd_channel;
  logic cmd_channel_ok;
  logic cmd_start;
  logic cmd_stop;
  logic rate_field_ok;
  logic build_table;
  logic [ChipW-1:0] build_prime;
  logic stat_mapped;
  logic cfg_mapped;
  logic [ApbDataW-1:0] fast_rdata;
  trk_err_e fast_err;
  logic fast;
  op_e slow_op;

  assign cmd_channel = ChannelW'(pwdata_i[7:0]);
  assign cmd_channel_ok = 32'(pwdata_i[7:0]) < NumChannels;
  assign cmd_start = pwdata_i[9:8] == 2'b01;
  assign cmd_stop = pwdata_i[9:8] == 2'b10;
  assign rate_field_ok = merged[1:0] != 2'd3 && 32'(rate_lanes(
      trk_rate_e'(merged[1:0])
  )) <= NumLanes;
  assign build_table = pwdata_i[16];
  assign build_prime = pwdata_i[ChipW-1:0];
  assign stat_mapped = window_word <= StatOverruns
      || (window_word >= StatMeasFirst && window_word <= StatMeasLast);
  assign cfg_mapped = 32'(window_word) < CfgWords;

  always_comb begin
    fast_rdata = '0;
    fast_err   = TRK_ERR_NONE;
    fast       = 1'b1;
    slow_op    = OP_CFG;

    if (in_global) begin
      if (!global_mapped) begin
        fast_err = TRK_ERR_UNMAPPED;
      end else if (!pwrite_i) begin
        fast_rdata = global_rdata;
      end else if (global_read_only) begin
        fast_err = TRK_ERR_READ_ONLY;
      end else begin
        unique case (reg_word)
          RegCtrl: begin
            if (!all_strobes || !pwdata_i[0]) begin
              fast_err = TRK_ERR_FIELD;
            end else if (fifo_empty) begin
              fast_err = TRK_ERR_DATA_EMPTY;
            end
          end
          RegChCmd: begin
            if (!all_strobes || !(cmd_start || cmd_stop) || !cmd_channel_ok) begin
              fast_err = TRK_ERR_FIELD;
            end else if (cmd_start && active[cmd_channel]) begin
              fast_err = TRK_ERR_BUSY;
            end else if (cmd_start) begin
              fast    = 1'b0;
              slow_op = OP_START;
            end
          end
          RegTableBuild: begin
            if (!all_strobes || build_prime < ChipW'(3) || !build_prime[0]) begin
              fast_err = TRK_ERR_FIELD;
            end else if (table_used[build_table]) begin
              fast_err = TRK_ERR_SLOT_USED;
            end else if (table_status_i[build_table].building) begin
              fast_err = TRK_ERR_TABLE_BUSY;
            end else begin
              fast    = 1'b0;
              slow_op = OP_BUILD;
            end
          end
          RegRate: begin
            if (any_active) begin
              fast_err = TRK_ERR_BUSY;
            end else if (!rate_field_ok) begin
              fast_err = TRK_ERR_FIELD;
            end
          end
          RegLockCfg: begin
            if (any_active) begin
              fast_err = TRK_ERR_BUSY;
            end else if (merged[7:4] > 4'd8) begin
              fast_err = TRK_ERR_FIELD;
            end
          end
          RegLockThresh, RegCn0Thresh: begin
            if (any_active) begin
              fast_err = TRK_ERR_BUSY;
            end
          end
          default: ;
        endcase
      end
    end else if (in_profile) begin
      if (coef_index == 3'd7) begin
        fast_err = TRK_ERR_UNMAPPED;
      end else if (!pwrite_i) begin
        fast_rdata = 32'(coef_read);
      end else if (any_active) begin
        fast_err = TRK_ERR_BUSY;
      end
    end else if (in_cfg) begin
      if (!channel_ok || !cfg_mapped) begin
        fast_err = TRK_ERR_UNMAPPED;
      end else if (pwrite_i && active[channel]) begin
        fast_err = TRK_ERR_BUSY;
      end else begin
        fast    = 1'b0;
        slow_op = OP_CFG;
      end
    end else if (in_stat) begin
      if (!channel_ok || !stat_mapped) begin
        fast_err = TRK_ERR_UNMAPPED;
      end else if (window_word == StatEvents) begin
        fast_rdata = pwrite_i ? '0 : 32'(events[channel]);
      end else if (pwrite_i) begin
        fast_err = TRK_ERR_READ_ONLY;
      end else begin
        fast    = 1'b0;
        slow_op = window_word >= StatMeasFirst ? OP_MEAS : OP_STATUS;
      end
    end else if (in_mem) begin
      if (pwrite_i && mem_used[paddr_i[12:9]]) begin
        fast_err = TRK_ERR_SLOT_USED;
      end else begin
        fast    = 1'b0;
        slow_op = OP_CODE;
      end
    end else if (in_sec) begin
      if (pwrite_i && sec_used[paddr_i[10:8]]) begin
        fast_err = TRK_ERR_SLOT_USED;
      end else begin
        fast    = 1'b0;
        slow_op = OP_SEC;
      end
    end else if (in_residue) begin
      if (pwrite_i) begin
        fast_err = TRK_ERR_READ_ONLY;
      end else if (table_status_i[paddr_i[11]].building) begin
        fast_err = TRK_ERR_TABLE_BUSY;
      end else begin
        fast    = 1'b0;
        slow_op = OP_CODE;
      end
    end else begin
      fast_err = TRK_ERR_UNMAPPED;
    end
  end

  // APB transfer
  apb_state_e apb_q;
  op_e op_q;
  logic write_q;
  logic [ApbAddrW-1:0] addr_q;
  logic [ApbDataW-1:0] wdata_q;
  logic [3:0] strb_q;
  logic [ChannelW-1:0] channel_q;
  logic [ApbDataW-1:0] rdata_q;
  trk_err_e err_q;
  logic sent_q;
  logic first;
  logic fast_done;
  logic slow_done;
  logic [ApbDataW-1:0] slow_rdata;
  trk_err_e slow_err;
  logic done;
  trk_err_e done_err;

  assign first = live_q && apb_q == APB_IDLE && access;
  assign fast_done = first && fast;
  assign done = fast_done || apb_q == APB_DONE;
  assign done_err = apb_q == APB_DONE ? err_q : fast_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_q <= APB_IDLE;
    end else begin
      unique case (apb_q)
        APB_IDLE: apb_q <= first && !fast ? APB_WAIT : APB_IDLE;
        APB_WAIT: apb_q <= slow_done ? APB_DONE : APB_WAIT;
        default:  apb_q <= APB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (first && !fast) begin
      op_q      <= slow_op;
      write_q   <= pwrite_i;
      addr_q    <= paddr_i;
      wdata_q   <= pwdata_i;
      strb_q    <= pstrb_i;
      channel_q <= slow_op == OP_START ? cmd_channel : channel;
    end
    if (apb_q == APB_WAIT && slow_done) begin
      rdata_q <= slow_rdata;
      err_q   <= slow_err;
    end
  end

  assign pready_o = done;
  assign prdata_o  = !done || done_err != TRK_ERR_NONE ? '0 :
                     apb_q == APB_DONE ? rdata_q : fast_rdata;
  assign pslverr_o = done && done_err != TRK_ERR_NONE;

  // Slow accesses
  logic cfg_done;
  logic [ApbDataW-1:0] cfg_rdata;
  logic start_done;
  trk_err_e start_err;
  logic status_done;
  trk_ctrl_status_t status_word;
  logic meas_done;
  logic [ApbDataW-1:0] meas_rdata;
  logic code_taken;
  logic sec_taken;
  logic code_answer;
  logic sec_answer;
  logic [ApbDataW-1:0] status_rdata;
  logic [StatWordW-1:0] word_q;

  assign word_q = addr_q[6:2];
  assign code_taken = code_valid_o && code_ready_i;
  assign sec_taken = sec_valid_o && sec_ready_i;
  assign code_answer = apb_q == APB_WAIT && op_q == OP_CODE && (sent_q || code_taken)
      && (write_q ? code_taken : code_rvalid_i);
  assign sec_answer = apb_q == APB_WAIT && op_q == OP_SEC && (sent_q || sec_taken)
      && (write_q ? sec_taken : sec_rvalid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else if (apb_q != APB_WAIT) begin
      sent_q <= 1'b0;
    end else if (code_taken || sec_taken) begin
      sent_q <= 1'b1;
    end
  end

  assign code_valid_o = apb_q == APB_WAIT && op_q == OP_CODE && !sent_q;
  assign code_o = '{
          write: write_q,
          space: addr_q[15:14] == 2'b11 ? CODE_SPACE_RESIDUE : CODE_SPACE_MEM,
          index: addr_q[15:14] == 2'b11 ? CodeIndexW'(addr_q[11:2]) : addr_q[12:2],
          wdata: wdata_q,
          strb: strb_q
      };
  assign sec_valid_o = apb_q == APB_WAIT && op_q == OP_SEC && !sent_q;
  assign sec_o = '{
          write: write_q,
          space: CODE_SPACE_SEC,
          index: CodeIndexW'(addr_q[10:2]),
          wdata: wdata_q,
          strb: strb_q
      };

  assign table_build_valid_o = apb_q == APB_WAIT && op_q == OP_BUILD;
  assign table_build_o = '{table_id: wdata_q[16], prime: wdata_q[ChipW-1:0]};

  always_comb begin
    status_rdata = '0;
    unique case (word_q)
      StatStatus: begin
        status_rdata[1:0] = state_i[channel_q];
        status_rdata[3:2] = tags_i[channel_q];
        status_rdata[4]   = status_word.mode;
        status_rdata[5]   = status_word.bit_sync;
        status_rdata[6]   = status_word.sec_sync;
        status_rdata[7]   = status_word.inverted;
      end
      5'd2:    status_rdata[LockW-1:0] = status_word.pl;
      5'd3:    status_rdata = {status_word.cn0_valid, 21'h0, status_word.cn0};
      default: status_rdata = {16'h0, status_word.loop_overruns, status_word.record_overruns};
    endcase
  end

  always_comb begin
    slow_done  = 1'b0;
    slow_rdata = '0;
    slow_err   = TRK_ERR_NONE;
    unique case (op_q)
      OP_CFG: begin
        slow_done  = cfg_done;
        slow_rdata = write_q ? '0 : cfg_rdata;
      end
      OP_START: begin
        slow_done = start_done;
        slow_err  = start_err;
      end
      OP_STATUS: begin
        slow_done  = status_done;
        slow_rdata = status_rdata;
      end
      OP_MEAS: begin
        slow_done  = meas_done;
        slow_rdata = meas_rdata;
      end
      OP_CODE: begin
        slow_done  = code_answer;
        slow_rdata = write_q ? '0 : code_rdata_i;
      end
      OP_SEC: begin
        slow_done  = sec_answer;
        slow_rdata = write_q ? '0 : sec_rdata_i;
      end
      default: slow_done = table_build_ready_i;
    endcase
  end

  logic clear_valid;
  logic clear_ready;
  logic record_overrun;
  logic loop_overrun;
  logic events_write;
  trk_events_t events_clear;

  mrj_trk_ctrl_start u_start (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rate_i         (rate_q),
      .table_status_i (table_status_i),
      .cfg_req_i      (apb_q == APB_WAIT && op_q == OP_CFG),
      .cfg_write_i    (write_q),
      .cfg_channel_i  (channel_q),
      .cfg_word_i     (CfgWordW'(addr_q[6:2])),
      .cfg_wdata_i    (wdata_q),
      .cfg_strb_i     (strb_q),
      .cfg_done_o     (cfg_done),
      .cfg_rdata_o    (cfg_rdata),
      .start_req_i    (apb_q == APB_WAIT && op_q == OP_START),
      .start_channel_i(channel_q),
      .start_tag_i    (tags_i[channel_q] + 1'b1),
      .start_done_o   (start_done),
      .start_err_o    (start_err),
      .chan_start_o   (chan_start_o),
      .codegen_valid_o(codegen_start_valid_o),
      .codegen_ready_i(codegen_start_ready_i),
      .corr_valid_o   (corr_start_valid_o),
      .corr_ready_i   (corr_start_ready_i),
      .sync_valid_o   (sync_start_valid_o),
      .sync_ready_i   (sync_start_ready_i),
      .loops_valid_o  (loops_start_valid_o),
      .loops_ready_i  (loops_start_ready_i),
      .clear_valid_o  (clear_valid),
      .clear_ready_i  (clear_ready)
  );

  assign commit = clear_valid && clear_ready;
  assign events_write = fast_done && in_stat && channel_ok && window_word == StatEvents && pwrite_i;
  assign events_clear = pstrb_i[0] ? pwdata_i[NumEvents-1:0] : '0;

  mrj_trk_ctrl_status u_status (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tags_i          (tags),
      .start_late_i    (start_late_i),
      .stopped_i       (stopped_i),
      .clear_valid_i   (clear_valid),
      .clear_channel_i (chan_start_o.channel),
      .clear_ready_o   (clear_ready),
      .corr_valid_i    (corr_status_valid_i),
      .corr_ready_o    (corr_status_ready_o),
      .corr_i          (corr_status_i),
      .sync_valid_i    (sync_status_valid_i),
      .sync_ready_o    (sync_status_ready_o),
      .sync_i          (sync_status_i),
      .loop_valid_i    (loop_status_valid_i),
      .loop_ready_o    (loop_status_ready_o),
      .loop_i          (loop_status_i),
      .events_write_i  (events_write),
      .events_channel_i(channel),
      .events_clear_i  (events_clear),
      .read_req_i      (apb_q == APB_WAIT && op_q == OP_STATUS),
      .read_channel_i  (channel_q),
      .read_done_o     (status_done),
      .read_data_o     (status_word),
      .events_o        (events),
      .record_overrun_o(record_overrun),
      .loop_overrun_o  (loop_overrun)
  );

  logic tic_done;

  assign tic_done = block_done_valid_i && block_done_i.tic;

  mrj_trk_ctrl_meas u_meas (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .meas_valid_i  (meas_valid_i),
      .meas_channel_i(meas_channel_i),
      .meas_i        (meas_i),
      .tic_index_i   (TicIndexW'(tic_count + 1'b1)),
      .tic_done_i    (tic_done),
      .read_req_i    (apb_q == APB_WAIT && op_q == OP_MEAS),
      .read_channel_i(channel_q),
      .read_word_i   (4'(word_q - StatMeasFirst)),
      .read_done_o   (meas_done),
      .read_data_o   (meas_rdata)
  );

  // Data FIFO
  logic fifo_pop;
  logic fifo_pushed;
  logic fifo_dropped;

  assign fifo_pop = fast_done && fast_err == TRK_ERR_NONE && pwrite_i && in_global
      && reg_word == RegCtrl;

  mrj_trk_ctrl_fifo u_fifo (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (data_valid_i),
      .data_i   (data_i),
      .pop_i    (fifo_pop),
      .pushed_o (fifo_pushed),
      .dropped_o(fifo_dropped),
      .empty_o  (fifo_empty),
      .level_o  (fifo_level),
      .head_o   (fifo_head)
  );

  // Register writes, in the cycle a write completes
  logic write_ok;
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;

  assign write_ok = fast_done && fast_err == TRK_ERR_NONE && pwrite_i;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TIC] = tic_done;
    irq_set[IRQ_DATA] = fifo_pushed;
    irq_set[IRQ_ERROR] = done && done_err != TRK_ERR_NONE;
    irq_set[IRQ_RECORD_OVERRUN] = record_overrun;
    irq_set[IRQ_LOOP_OVERRUN] = loop_overrun;
    irq_set[IRQ_DATA_OVERFLOW] = fifo_dropped;
    irq_set[IRQ_SAMPLE_OVERRUN] = sample_overrun_i;
    irq_clear = '0;
    if (write_ok && in_global && reg_word == RegIrqStatus && pstrb_i[0]) begin
      irq_clear = pwdata_i[NumIrq-1:0];
    end
    irq_clear[IRQ_CHANNEL] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q        <= RATE_20M46;
      tic_period_q  <= '0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      err_code_q    <= TRK_ERR_NONE;
      event_mask_q  <= '0;
      lock_cfg_q    <= '0;
      lock_thresh_q <= '0;
      cn0_thresh_q  <= '0;
      coefs_q       <= '0;
      irq_o         <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_o        <= ((irq_bits & irq_enable_q) != '0);

      if (done && done_err != TRK_ERR_NONE) begin
        err_code_q <= done_err;
      end

      for (int coef = 0; coef < CoefsPerProfile; coef++) begin
        if (write_ok && in_profile && coef_index == 3'(coef)) begin
          coefs_q[profile_index][coef] <= CoefW'(
              (32'(coefs_q[profile_index][coef]) & ~strb_mask) | (pwdata_i & strb_mask));
        end
      end

      if (write_ok && in_global) begin
        unique case (reg_word)
          RegIrqEnable: begin
            if (pstrb_i[0]) begin
              irq_enable_q <= pwdata_i[NumIrq-1:0];
            end
          end
          RegRate:    rate_q <= trk_rate_e'(merged[1:0]);
          RegTicPeriod: begin
            tic_period_q <= TicPeriodW'(
                (32'(tic_period_q) & ~strb_mask) | (pwdata_i & strb_mask));
          end
          RegEventMask: begin
            if (pstrb_i[0]) begin
              event_mask_q <= pwdata_i[NumEvents-1:0];
            end
          end
          RegLockCfg:    lock_cfg_q <= merged[15:0];
          RegLockThresh: lock_thresh_q <= (lock_thresh_q & ~strb_mask) | (pwdata_i & strb_mask);
          RegCn0Thresh: begin
            cn0_thresh_q <= Cn0W'((32'(cn0_thresh_q) & ~strb_mask) | (pwdata_i & strb_mask));
          end
          default: ;
        endcase
      end
    end
  end

  assign rate_write_o = write_ok && in_global && reg_word == RegRate;
  assign tic_write_o  = write_ok && in_global && reg_word == RegTicPeriod;

  // TIC, overflow and timing counters
  mrj_trk_ctrl_counters u_counters (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (block_i.valid),
      .block_done_valid_i (block_done_valid_i),
      .block_done_i       (block_done_i),
      .dropped_i          (fifo_dropped),
      .update_time_valid_i(update_time_valid_i),
      .update_time_i      (update_time_i),
      .clear_visit_max_i  (write_ok && in_global && reg_word == RegVisitMax),
      .clear_update_max_i (write_ok && in_global && reg_word == RegUpdateMax),
      .tic_count_o        (tic_count),
      .tic_sample_o       (tic_sample),
      .overflow_o         (overflow),
      .visit_max_o        (visit_max),
      .update_max_o       (update_max),
      .cycle_o            (cycle)
  );

  // Outputs to the units
  assign rate_o = rate_q;
  assign tic_period_o = tic_period_q;
  assign cycle_o = cycle;

  always_comb begin
    for (int profile = 0; profile < NumProfiles; profile++) begin
      trk_coef_t [CoefsPerProfile-1:0] coefs;
      for (int coef = 0; coef < CoefsPerProfile; coef++) begin
        coefs[coef] = '{
            mant: coefs_q[profile][coef][CoefMantW-1:0],
            shift: coefs_q[profile][coef][CoefW-1:CoefMantW]
        };
      end
      profiles_o[profile] = '{
          kp0: coefs[0],
          kp1: coefs[1],
          kp2: coefs[2],
          kf1: coefs[3],
          kf2: coefs[4],
          kc0: coefs[5],
          kc1: coefs[6]
      };
    end
  end

  assign lock_cfg_o = '{
          pl_shift: lock_cfg_q[3:0],
          cn0_log2: lock_cfg_q[7:4],
          loss_count: lock_cfg_q[15:8],
          pl_lock: lock_thresh_q[15:0],
          pl_loss: lock_thresh_q[31:16],
          cn0_loss: cn0_thresh_q
      };

  // Start and stop to the sequencer, in the cycle the access completes
  assign start_valid_o = apb_q == APB_DONE && op_q == OP_START && err_q == TRK_ERR_NONE;
  assign start_o = '{channel: channel_q, start_sample: chan_start_o.cfg.start_sample};
  assign stop_valid_o = write_ok && in_global && reg_word == RegChCmd && cmd_stop;
  assign stop_channel_o = cmd_channel;

  logic [2:0] unused_prot;
  logic unused_block;
  logic [2:0] unused_addr;

  assign unused_prot  = pprot_i;
  assign unused_block = ^{block_i.first_sample, block_i.tic, block_i.bank};
  assign unused_addr  = {addr_q[13], addr_q[1:0]};

  // Assertions
  `MRJ_ASSERT_KNOWN(ReadyKnown, pready_o)
  `MRJ_ASSERT_KNOWN(IrqKnown, irq_o)
  `MRJ_ASSERT_KNOWN(StartValidKnown, start_valid_o)
  `MRJ_ASSERT_KNOWN(StopValidKnown, stop_valid_o)
  `MRJ_ASSERT_KNOWN(BlockDoneKnown, block_done_valid_i)
  `MRJ_ASSERT_KNOWN(DataValidKnown, data_valid_i)
  `MRJ_ASSERT(AccessKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i}))
  `MRJ_ASSERT(WriteDataKnown, access && pwrite_i |-> !$isunknown({pwdata_i, pstrb_i}))
  `MRJ_ASSERT(AccessHeld, access && !pready_o |=> access && $stable({pwrite_i, paddr_i}))
  `MRJ_ASSERT(AccessBounded, access && !pready_o |-> ##[1:ApbWaitMax] pready_o)
  `MRJ_ASSERT(ReadyOnlyInAccess, pready_o |-> access)
  // The data FIFO loads its head in the cycle after a pop, which is a setup phase at most
  `MRJ_ASSERT(SetupAfterDone, pready_o |=> !penable_i)
  `MRJ_ASSERT(ErrorOnlyWithReady, pslverr_o |-> pready_o)
  `MRJ_ASSERT(StartOnlyWhenStopped, start_valid_o |-> state_i[start_o.channel] == CH_STOPPED)
  `MRJ_ASSERT(StartChannelInRange, start_valid_o |-> 32'(start_o.channel) < NumChannels)
  `MRJ_ASSERT(StopChannelInRange, stop_valid_o |-> 32'(stop_channel_o) < NumChannels)
  `MRJ_ASSERT_STABLE(CodeStable, code_valid_o, code_ready_i, code_o)
  `MRJ_ASSERT_STABLE(SecStable, sec_valid_o, sec_ready_i, sec_o)
  `MRJ_ASSERT_STABLE(BuildStable, table_build_valid_o, table_build_ready_i, table_build_o)
  `MRJ_ASSERT(CodeReadAnswered, code_rvalid_i |-> apb_q == APB_WAIT && op_q == OP_CODE)
  `MRJ_ASSERT(SecReadAnswered, sec_rvalid_i |-> apb_q == APB_WAIT && op_q == OP_SEC)
  `MRJ_ASSERT(MeasOutsideReset, meas_valid_i |-> live_q)
  `MRJ_ASSERT(
      MemWriteSlotFree,
      code_valid_o && code_o.write && code_o.space == CODE_SPACE_MEM |-> !mem_used[addr_q[12:9]])
  `MRJ_ASSERT(SecWriteSlotFree, sec_valid_o && sec_o.write |-> !sec_used[addr_q[10:8]])
  `MRJ_ASSERT(BuildTableFree, table_build_valid_o |-> !table_used[table_build_o.table_id])
  `MRJ_COVER(StartAccepted, start_valid_o)
  `MRJ_COVER(StartRefusedBusy, done && done_err == TRK_ERR_BUSY && op_q == OP_START)
  `MRJ_COVER(IrqClearMeetsSet, (irq_clear & irq_set) != '0)
  `MRJ_COVER(EventClearMeetsSet, events_write && events_clear != '0)
  `MRJ_COVER(RecentStartChecked, recent_q != '0 && first)

endmodule
