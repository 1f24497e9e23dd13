// Channel configuration RAM and channel start of the tracking control unit
//
// The configuration lives in two single-port RAMs, words 0 to 15 of every
// channel in one and words 16 to 18 in the other, so a start reads the whole
// window in 16 cycles. We check the configuration in three registered steps,
// offer the start to codegen, corr, sync and the loops, and once all four have
// taken it we clear the channel's status and report the start as done.

`include "mrj_assert.svh"

module mrj_trk_ctrl_start
  import mrj_trk_pkg::*;
#(
    localparam int unsigned CfgWords = 19,
    localparam int unsigned WordW    = $clog2(CfgWords)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  trk_rate_e                             rate_i,
    input  trk_table_status_t [ResidueTables-1:0] table_status_i,
    input  logic                                  cfg_req_i,
    input  logic                                  cfg_write_i,
    input  logic              [     ChannelW-1:0] cfg_channel_i,
    input  logic              [        WordW-1:0] cfg_word_i,
    input  logic              [     ApbDataW-1:0] cfg_wdata_i,
    input  logic              [              3:0] cfg_strb_i,
    output logic                                  cfg_done_o,
    output logic              [     ApbDataW-1:0] cfg_rdata_o,
    input  logic                                  start_req_i,
    input  logic              [     ChannelW-1:0] start_channel_i,
    input  logic              [      RunTagW-1:0] start_tag_i,
    output logic                                  start_done_o,
    output trk_err_e                              start_err_o,
    output trk_chan_start_t                       chan_start_o,
    output logic                                  codegen_valid_o,
    input  logic                                  codegen_ready_i,
    output logic                                  corr_valid_o,
    input  logic                                  corr_ready_i,
    output logic                                  sync_valid_o,
    input  logic                                  sync_ready_i,
    output logic                                  loops_valid_o,
    input  logic                                  loops_ready_i,
    output logic                                  clear_valid_o,
    input  logic                                  clear_ready_i
);

  localparam int unsigned LowWords = 16;
  localparam int unsigned HighWords = 4;
  localparam int unsigned LowAddrW = ChannelW + 4;
  localparam int unsigned HighAddrW = ChannelW + 2;
  localparam int unsigned NumUnits = 4;
  localparam int unsigned ScaledW = 39;
  localparam int unsigned ClampW = CodeWordW + 1;

  // Defined bits of every word. The RAM is never cleared, so we mask the
  // reserved bits on the way out.
  localparam logic [CfgWords-1:0][ApbDataW-1:0] DefinedWords = {
    32'hFFFF_FFFF,  // START_SAMPLE
    32'hFFFF_FFFF,  // START_FRAC
    32'h0000_3FFF,  // START_CHIP
    32'h0000_0001,  // CODE_WORD_INT
    32'hFFFF_FFFF,  // CODE_WORD
    32'hFFFF_FFFF,  // CARR_WORD
    32'h00FF_FFFF,  // AID
    32'h0000_FFFF,  // BUMP
    32'h0000_1F33,  // LOOP
    32'h0000_1F1F,  // TAPS
    32'hFFFF_1F1F,  // SYNC
    32'h001F_0FFF,  // SECONDARY
    32'h3FFF_3FFF,  // WEIL
    32'h3FFF_3FFF,  // LFSR_B1
    32'h3FFF_3FFF,  // LFSR_B0
    32'h3FFF_3FFF,  // LFSR_A1
    32'h3FFF_3FFF,  // LFSR_A0
    32'h0000_3FFF,  // CODE_LEN
    32'h0000_7F3F  // MODE
  };
  localparam logic [2**WordW-1:0][ApbDataW-1:0] DefinedBits = (2 ** WordW * ApbDataW)'(DefinedWords);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CFG_CAPTURE,
    ST_CFG_ANSWER,
    ST_READ,
    ST_CHECK,
    ST_LIMIT,
    ST_DECIDE,
    ST_OFFER
  } state_e;

  state_e state_q;
  logic [3:0] count_q;
  logic capture_q;
  logic [3:0] capture_word_q;
  logic last_capture;

  assign last_capture = capture_q && capture_word_q == 4'(LowWords - 1);

  // RAM ports
  logic low_req;
  logic high_req;
  logic low_word;
  logic [LowAddrW-1:0] low_addr;
  logic [HighAddrW-1:0] high_addr;
  logic [ApbDataW-1:0] write_mask;
  logic [ApbDataW-1:0] low_rdata;
  logic [ApbDataW-1:0] high_rdata;
  logic [ApbDataW-1:0] strb_mask;
  logic cfg_issue;

  assign cfg_issue = state_q == ST_IDLE && cfg_req_i;
  assign low_word  = cfg_word_i < WordW'(LowWords);

  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      strb_mask[8*byte_index+:8] = {8{cfg_strb_i[byte_index]}};
    end
    write_mask = strb_mask;
  end

  always_comb begin
    low_req   = 1'b0;
    high_req  = 1'b0;
    low_addr  = {cfg_channel_i, cfg_word_i[3:0]};
    high_addr = {cfg_channel_i, cfg_word_i[1:0]};
    if (cfg_issue) begin
      low_req  = low_word;
      high_req = !low_word;
    end else if (state_q == ST_READ) begin
      low_req   = 1'b1;
      high_req  = count_q < 4'(CfgWords - LowWords);
      low_addr  = {start_channel_i, count_q};
      high_addr = {start_channel_i, count_q[1:0]};
    end
  end

  mrj_ram_sp_mask #(
      .Words(NumChannels * LowWords),
      .Width(ApbDataW)
  ) u_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (low_req),
      .we_i   (cfg_issue && cfg_write_i),
      .addr_i (low_addr),
      .wdata_i(cfg_wdata_i),
      .bmask_i(write_mask),
      .rdata_o(low_rdata)
  );

  mrj_ram_sp_mask #(
      .Words(NumChannels * HighWords),
      .Width(ApbDataW)
  ) u_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (high_req),
      .we_i   (cfg_issue && cfg_write_i),
      .addr_i (high_addr),
      .wdata_i(cfg_wdata_i),
      .bmask_i(write_mask),
      .rdata_o(high_rdata)
  );

  // Sequence
  logic [NumUnits-1:0] taken_q;
  logic [NumUnits-1:0] offered;
  logic [NumUnits-1:0] accepted;
  logic all_taken;
  logic clearing_q;
  trk_err_e err_d;

  assign offered   = (state_q == ST_OFFER && !clearing_q) ? ~taken_q : '0;
  assign accepted  = offered & {loops_ready_i, sync_ready_i, corr_ready_i, codegen_ready_i};
  assign all_taken = (taken_q | accepted) == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      count_q    <= '0;
      capture_q  <= 1'b0;
      taken_q    <= '0;
      clearing_q <= 1'b0;
    end else begin
      capture_q <= state_q == ST_READ;
      unique case (state_q)
        ST_IDLE: begin
          count_q <= '0;
          taken_q <= '0;
          if (cfg_req_i) begin
            state_q <= cfg_write_i ? ST_CFG_ANSWER : ST_CFG_CAPTURE;
          end else if (start_req_i) begin
            state_q <= ST_READ;
          end
        end
        ST_CFG_CAPTURE: state_q <= ST_CFG_ANSWER;
        ST_CFG_ANSWER: state_q <= ST_IDLE;
        ST_READ: begin
          count_q <= count_q + 1'b1;
          if (count_q == 4'(LowWords - 1)) begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (!capture_q) begin
            state_q <= ST_LIMIT;
          end
        end
        ST_LIMIT: state_q <= ST_DECIDE;
        ST_DECIDE: state_q <= err_d == TRK_ERR_NONE ? ST_OFFER : ST_IDLE;
        default: begin
          taken_q <= taken_q | accepted;
          if (all_taken) begin
            clearing_q <= 1'b1;
          end
          if (clearing_q && clear_ready_i) begin
            clearing_q <= 1'b0;
            state_q    <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Configuration access answers, the request held until we answer
  logic [ApbDataW-1:0] cfg_data_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_CFG_CAPTURE) begin
      cfg_data_q <= (low_word ? low_rdata : high_rdata) & DefinedBits[cfg_word_i];
    end
  end

  assign cfg_done_o  = state_q == ST_CFG_ANSWER;
  assign cfg_rdata_o = cfg_data_q;

  // Words into the start payload as they arrive
  trk_chan_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    capture_word_q <= count_q;
    if (capture_q) begin
      unique case (capture_word_q)
        4'd0: begin
          cfg_q.code_src   <= trk_code_src_e'(low_rdata[1:0]);
          cfg_q.boc        <= low_rdata[2];
          cfg_q.component  <= trk_component_e'(low_rdata[3]);
          cfg_q.weil_mode  <= trk_weil_mode_e'(low_rdata[4]);
          cfg_q.weil_table <= low_rdata[5];
          cfg_q.mem_slot   <= low_rdata[11:8];
          cfg_q.sec_slot   <= low_rdata[14:12];
          cfg_q.start_chip <= high_rdata[ChipW-1:0];
        end
        4'd1: begin
          cfg_q.code_len   <= low_rdata[ChipW-1:0];
          cfg_q.start_frac <= high_rdata;
        end
        4'd2: begin
          cfg_q.lfsr_a.taps  <= low_rdata[ChipW-1:0];
          cfg_q.lfsr_a.init  <= low_rdata[16+:ChipW];
          cfg_q.start_sample <= high_rdata;
        end
        4'd3: begin
          cfg_q.lfsr_a.out_mask  <= low_rdata[ChipW-1:0];
          cfg_q.lfsr_a.short_len <= low_rdata[16+:ChipW];
        end
        4'd4: begin
          cfg_q.lfsr_b.taps <= low_rdata[ChipW-1:0];
          cfg_q.lfsr_b.init <= low_rdata[16+:ChipW];
        end
        4'd5: begin
          cfg_q.lfsr_b.out_mask  <= low_rdata[ChipW-1:0];
          cfg_q.lfsr_b.short_len <= low_rdata[16+:ChipW];
        end
        4'd6: begin
          cfg_q.weil_index <= low_rdata[ChipW-1:0];
          cfg_q.weil_pos   <= low_rdata[16+:ChipW];
        end
        4'd7: begin
          cfg_q.sec_len    <= low_rdata[SecLenW-1:0];
          cfg_q.sec_errors <= low_rdata[16+:SecErrorsW];
        end
        4'd8: begin
          cfg_q.bit_len    <= low_rdata[BitLenW-1:0];
          cfg_q.coh_epochs <= low_rdata[8+:EpochsW];
          cfg_q.bit_count  <= low_rdata[16+:HistW];
          cfg_q.bit_margin <= low_rdata[24+:HistW];
        end
        4'd9: begin
          cfg_q.offset_near <= low_rdata[OffsetW-1:0];
          cfg_q.offset_far  <= low_rdata[8+:OffsetW];
        end
        4'd10: begin
          cfg_q.profile_pull_in <= low_rdata[ProfileW-1:0];
          cfg_q.profile_track   <= low_rdata[4+:ProfileW];
          cfg_q.epoch_ms        <= low_rdata[8+:EpochMsW];
        end
        4'd11: begin
          cfg_q.bump_window <= low_rdata[BumpW-1:0];
          cfg_q.bump_count  <= low_rdata[8+:BumpW];
        end
        4'd12:   cfg_q.aid_ratio <= low_rdata[RatioW-1:0];
        4'd13:   cfg_q.carr_word <= low_rdata;
        4'd14:   cfg_q.code_word[CodeFracW-1:0] <= low_rdata;
        default: cfg_q.code_word[CodeWordW-1] <= low_rdata[0];
      endcase
    end
  end

  // Start checks, first step
  logic table_building_q;
  logic table_valid_q;
  logic weil_q;
  logic config_ok_q;
  logic lfsr_q;
  logic word_zero_q;
  logic [ClampW-1:0] clamped_q;
  logic config_ok;

  always_comb begin
    logic [ChipW-1:0] prime;
    logic source_ok;
    logic length_ok;
    logic weil_ok;
    logic chip_ok;
    logic taps_ok;
    logic secondary_ok;
    logic sync_ok;
    logic bump_ok;

    prime = table_status_i[cfg_q.weil_table].prime;
    source_ok = cfg_q.code_src != trk_code_src_e'(2'd3);
    length_ok = cfg_q.code_len >= ChipW'(MinCodeLen)
        && (cfg_q.code_src != TRK_CODE_MEMORY || cfg_q.code_len <= ChipW'(MemCodeChips));
    weil_ok = cfg_q.code_src != TRK_CODE_WEIL
        || (cfg_q.weil_index < prime && cfg_q.weil_pos != '0
            && cfg_q.weil_pos <= prime);
    chip_ok = cfg_q.start_chip < cfg_q.code_len;
    taps_ok = cfg_q.offset_near != '0 && cfg_q.offset_near <= OffsetW'(8)
        && cfg_q.offset_far >= cfg_q.offset_near && cfg_q.offset_far <= OffsetW'(16);
    secondary_ok = cfg_q.sec_len <= SecLenW'(SecChips);
    sync_ok = cfg_q.bit_len != '0 && cfg_q.bit_len <= BitLenW'(MaxCohEpochs)
        && cfg_q.coh_epochs != '0 && cfg_q.coh_epochs <= EpochsW'(MaxCohEpochs)
        && cfg_q.epoch_ms != '0;
    bump_ok = !cfg_q.boc || cfg_q.bump_count == '0 || cfg_q.bump_window >= cfg_q.bump_count;
    config_ok = source_ok && length_ok && weil_ok && chip_ok && taps_ok && secondary_ok
        && sync_ok && bump_ok;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_CHECK) begin
      table_building_q <= table_status_i[cfg_q.weil_table].building;
      table_valid_q    <= table_status_i[cfg_q.weil_table].valid;
      weil_q           <= cfg_q.code_src == TRK_CODE_WEIL;
      config_ok_q      <= config_ok;
      lfsr_q           <= cfg_q.code_src == TRK_CODE_LFSR;
      word_zero_q      <= cfg_q.code_word == '0;
      clamped_q        <= ClampW'(cfg_q.code_word) + ClampW'(cfg_q.code_word >> CodeClampShift);
    end
  end

  // Second step, lanes times the clamped code word against the generator's reach
  logic [ScaledW-1:0] scaled;
  logic word_ok_q;

  always_comb begin
    unique case (rate_i)
      RATE_20M46: scaled = (ScaledW'(clamped_q) << 4) + (ScaledW'(clamped_q) << 2);
      RATE_4M092: scaled = ScaledW'(clamped_q) << 2;
      default:    scaled = ScaledW'(clamped_q) << 1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LIMIT) begin
      word_ok_q <= !word_zero_q && scaled <= (lfsr_q ? ChipsPerClockLfsr : ChipsPerClockOther);
    end
  end

  // Refusal reason, the first that applies

  always_comb begin
    err_d = TRK_ERR_NONE;
    if (weil_q && table_building_q) begin
      err_d = TRK_ERR_TABLE_BUSY;
    end else if (weil_q && !table_valid_q) begin
      err_d = TRK_ERR_TABLE_INVALID;
    end else if (!config_ok_q || !word_ok_q) begin
      err_d = TRK_ERR_CONFIG;
    end
  end

  assign start_done_o = (state_q == ST_DECIDE && err_d != TRK_ERR_NONE)
      || (clearing_q && clear_ready_i);
  assign start_err_o = state_q == ST_DECIDE ? err_d : TRK_ERR_NONE;

  assign chan_start_o = '{channel: start_channel_i, tag: start_tag_i, cfg: cfg_q};
  assign {loops_valid_o, sync_valid_o, corr_valid_o, codegen_valid_o} = offered;
  assign clear_valid_o = clearing_q;

  // Assertions
  `MRJ_ASSERT_KNOWN(CfgReqKnown, cfg_req_i)
  `MRJ_ASSERT_KNOWN(StartReqKnown, start_req_i)
  `MRJ_ASSERT(OneRequest, !(cfg_req_i && start_req_i))
  `MRJ_ASSERT(CfgWordInRange, cfg_req_i |-> 32'(cfg_word_i) < CfgWords)
  `MRJ_ASSERT(
      StartHeld,
      state_q inside {ST_READ, ST_CHECK, ST_LIMIT, ST_DECIDE, ST_OFFER} |-> start_req_i && $stable
      (start_channel_i))
  `MRJ_ASSERT(CfgHeld, state_q inside {ST_CFG_CAPTURE, ST_CFG_ANSWER} |-> cfg_req_i && $stable
                       ({cfg_channel_i, cfg_word_i, cfg_write_i}))
  `MRJ_ASSERT(CaptureAfterRead, capture_q |-> $past(state_q == ST_READ))
  `MRJ_ASSERT(LastCaptureBeforeCheck, last_capture |-> state_q == ST_CHECK)
  `MRJ_ASSERT_STABLE(CodegenStable, codegen_valid_o, codegen_ready_i, chan_start_o)
  `MRJ_ASSERT_STABLE(CorrStable, corr_valid_o, corr_ready_i, chan_start_o)
  `MRJ_ASSERT_STABLE(SyncStable, sync_valid_o, sync_ready_i, chan_start_o)
  `MRJ_ASSERT_STABLE(LoopsStable, loops_valid_o, loops_ready_i, chan_start_o)
  `MRJ_ASSERT(OfferBounded, state_q == ST_OFFER |-> ##[0:ApbWaitMax] state_q != ST_OFFER)
  `MRJ_COVER(UnitsTakeApart, state_q == ST_OFFER && accepted != '0 && !all_taken)
  `MRJ_COVER(StartRefused, state_q == ST_DECIDE && err_d != TRK_ERR_NONE)

endmodule
