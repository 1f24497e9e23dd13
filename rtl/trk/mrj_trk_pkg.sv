// Shared parameters and types of the tracking engine

`ifndef MRJ_TRK_CHANNELS
`define MRJ_TRK_CHANNELS 64
`endif
`ifndef MRJ_TRK_LANES
`define MRJ_TRK_LANES 20
`endif

// The package carries the widths of every unit and build, and a build or a
// lint run of the package alone leaves some of them unused
/* verilator lint_off UNUSEDPARAM */

package mrj_trk_pkg;

  // Build size
  localparam int unsigned NumChannels = `MRJ_TRK_CHANNELS;
  localparam int unsigned NumLanes = `MRJ_TRK_LANES;
  localparam int unsigned ChannelW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned LaneW = (NumLanes > 1) ? $clog2(NumLanes) : 1;

  // Time base
  localparam int unsigned BlockCycles = 2640;
  localparam int unsigned VisitClocks = 33;
  localparam int unsigned VisitClocksCut = VisitClocks + 1;
  localparam int unsigned MaxBlockSamples = VisitClocks * NumLanes;
  localparam int unsigned BlockPosW = $clog2(MaxBlockSamples);
  localparam int unsigned SampleCountW = 32;
  localparam int unsigned TicPeriodW = 24;
  localparam int unsigned TicIndexW = 8;

  // Bounds that the units guarantee
  localparam int unsigned VisitOverheadMax = 16;
  localparam int unsigned UpdateCyclesMax = 16384;
  localparam int unsigned SearchCyclesMax = 17408;
  localparam int unsigned ApbWaitMax = 128;

  // Sample and correlator widths
  localparam int unsigned SampleW = 4;
  localparam int unsigned MixW = 5;
  localparam int unsigned NumTaps = 5;
  localparam int unsigned CorrW = 22;
  localparam int unsigned MaxCohEpochs = 20;
  localparam int unsigned EpochsW = 5;
  localparam int unsigned IntervalW = 27;

  // NCOs and code phase
  localparam int unsigned CarrW = 32;
  localparam int unsigned ChipW = 14;
  localparam int unsigned CodeFracW = 32;
  localparam int unsigned CodeWordW = 33;
  localparam int unsigned EpochW = 32;
  localparam int unsigned OffsetW = 5;
  localparam int unsigned RatioW = 24;
  localparam int unsigned MinCodeLen = 128;
  localparam int unsigned EpochMsW = 5;

  // Start check: lanes times the clamped code word, in units of 2^-32 chip
  localparam logic [38:0] ChipsPerClockLfsr = 39'd5 << 31;
  localparam logic [38:0] ChipsPerClockOther = 39'd3 << 31;
  localparam int unsigned CodeClampShift = 10;

  // Code sources
  localparam int unsigned CodeChipsMax = 16383;
  localparam int unsigned MemSlots = 16;
  localparam int unsigned MemSlotW = 4;
  localparam int unsigned MemCodeChips = 4096;
  localparam int unsigned SecSlots = 8;
  localparam int unsigned SecSlotW = 3;
  localparam int unsigned SecChips = 2048;
  localparam int unsigned SecLenW = 12;
  localparam int unsigned SecWindowMax = 32;
  localparam int unsigned SecErrorsW = 5;
  localparam int unsigned ResidueTables = 2;
  localparam int unsigned ResidueEntries = 16384;

  // Sync
  localparam int unsigned BitLenW = 5;
  localparam int unsigned HistW = 8;
  localparam int unsigned BumpW = 8;
  localparam int unsigned DataBits = 32;
  localparam int unsigned DataFifoDepth = 32;

  // Loops
  localparam int unsigned NumProfiles = 4;
  localparam int unsigned ProfileW = 2;
  localparam int unsigned CoefMantW = 16;
  localparam int unsigned CoefShiftW = 6;
  localparam int unsigned AngleW = 16;
  localparam int unsigned CordicIters = 16;
  localparam int unsigned CordicAngleW = 20;
  localparam int unsigned DiscW = 17;
  localparam int unsigned LockW = 17;
  localparam int unsigned LockThreshW = 16;
  localparam int unsigned PlShiftW = 4;
  localparam int unsigned Cn0LogW = 4;
  localparam int unsigned LossCountW = 8;
  localparam int unsigned Cn0W = 10;
  localparam int unsigned Cn0Offset = 240;
  localparam int unsigned Cn0Scale = 24660;
  localparam int unsigned LoopStateW = 64;
  localparam int unsigned LoopSatExp = 62;
  localparam int unsigned RunTagW = 2;
  localparam int unsigned StampW = 20;

  // APB
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam logic [31:0] IdValue = 32'h4D52_4A54;

  typedef enum logic [1:0] {
    RATE_20M46 = 2'd0,
    RATE_4M092 = 2'd1,
    RATE_2M046 = 2'd2
  } trk_rate_e;

  typedef enum logic [1:0] {
    TRK_CODE_LFSR   = 2'd0,
    TRK_CODE_WEIL   = 2'd1,
    TRK_CODE_MEMORY = 2'd2
  } trk_code_src_e;

  typedef enum logic {
    COMP_DATA  = 1'b0,
    COMP_PILOT = 1'b1
  } trk_component_e;

  typedef enum logic {
    TRK_WEIL_INSERT   = 1'b0,
    TRK_WEIL_TRUNCATE = 1'b1
  } trk_weil_mode_e;

  typedef enum logic [1:0] {
    CH_STOPPED  = 2'd0,
    CH_ARMED    = 2'd1,
    CH_RUNNING  = 2'd2,
    CH_STOPPING = 2'd3
  } trk_chan_state_e;

  typedef enum logic {
    LOOP_PULL_IN = 1'b0,
    LOOP_TRACK   = 1'b1
  } trk_loop_state_e;

  typedef enum logic [1:0] {
    STEP_NONE       = 2'd0,
    STEP_PLUS_HALF  = 2'd1,
    STEP_MINUS_HALF = 2'd2
  } trk_step_e;

  // Correlator taps, in record order
  typedef enum logic [2:0] {
    TAP_VE = 3'd0,
    TAP_E  = 3'd1,
    TAP_P  = 3'd2,
    TAP_L  = 3'd3,
    TAP_VL = 3'd4
  } trk_tap_e;

  // Bit positions of CH_EVENTS
  typedef enum logic [2:0] {
    EV_START_LATE     = 3'd0,
    EV_BIT_SYNC       = 3'd1,
    EV_SEC_SYNC       = 3'd2,
    EV_PHASE_LOCK     = 3'd3,
    EV_LOSS_OF_LOCK   = 3'd4,
    EV_RECORD_OVERRUN = 3'd5,
    EV_LOOP_OVERRUN   = 3'd6,
    EV_STOPPED        = 3'd7
  } trk_event_e;

  localparam int unsigned NumEvents = 8;

  // Bit positions of IRQ_STATUS
  typedef enum logic [2:0] {
    IRQ_TIC            = 3'd0,
    IRQ_DATA           = 3'd1,
    IRQ_CHANNEL        = 3'd2,
    IRQ_ERROR          = 3'd3,
    IRQ_RECORD_OVERRUN = 3'd4,
    IRQ_LOOP_OVERRUN   = 3'd5,
    IRQ_DATA_OVERFLOW  = 3'd6,
    IRQ_SAMPLE_OVERRUN = 3'd7
  } trk_irq_e;

  // Refusal reasons reported in ERR_CODE
  typedef enum logic [3:0] {
    TRK_ERR_NONE          = 4'd0,
    TRK_ERR_FIELD         = 4'd1,
    TRK_ERR_BUSY          = 4'd2,
    TRK_ERR_CONFIG        = 4'd3,
    TRK_ERR_SLOT_USED     = 4'd4,
    TRK_ERR_TABLE_BUSY    = 4'd5,
    TRK_ERR_TABLE_INVALID = 4'd6,
    TRK_ERR_UNMAPPED      = 4'd7,
    TRK_ERR_READ_ONLY     = 4'd8,
    TRK_ERR_DATA_EMPTY    = 4'd9
  } trk_err_e;

  typedef logic [NumEvents-1:0] trk_events_t;

  typedef struct packed {
    logic [ChipW-1:0] taps;
    logic [ChipW-1:0] init;
    logic [ChipW-1:0] out_mask;
    logic [ChipW-1:0] short_len;
  } trk_lfsr_cfg_t;

  typedef struct packed {
    logic [CoefMantW-1:0]  mant;
    logic [CoefShiftW-1:0] shift;
  } trk_coef_t;

  typedef struct packed {
    trk_coef_t kp0;
    trk_coef_t kp1;
    trk_coef_t kp2;
    trk_coef_t kf1;
    trk_coef_t kf2;
    trk_coef_t kc0;
    trk_coef_t kc1;
  } trk_profile_t;

  // Lock detector settings, global
  typedef struct packed {
    logic [PlShiftW-1:0]           pl_shift;
    logic [Cn0LogW-1:0]            cn0_log2;
    logic [LossCountW-1:0]         loss_count;
    logic signed [LockThreshW-1:0] pl_lock;
    logic signed [LockThreshW-1:0] pl_loss;
    logic [Cn0W-1:0]               cn0_loss;
  } trk_lock_cfg_t;

  // Channel configuration, written while the channel is stopped
  typedef struct packed {
    trk_code_src_e           code_src;
    logic                    boc;
    trk_component_e          component;
    trk_weil_mode_e          weil_mode;
    logic                    weil_table;
    logic [MemSlotW-1:0]     mem_slot;
    logic [SecSlotW-1:0]     sec_slot;
    logic [ChipW-1:0]        code_len;
    trk_lfsr_cfg_t           lfsr_a;
    trk_lfsr_cfg_t           lfsr_b;
    logic [ChipW-1:0]        weil_index;
    logic [ChipW-1:0]        weil_pos;
    logic [SecLenW-1:0]      sec_len;
    logic [SecErrorsW-1:0]   sec_errors;
    logic [BitLenW-1:0]      bit_len;
    logic [EpochsW-1:0]      coh_epochs;
    logic [HistW-1:0]        bit_count;
    logic [HistW-1:0]        bit_margin;
    logic [OffsetW-1:0]      offset_near;
    logic [OffsetW-1:0]      offset_far;
    logic [ProfileW-1:0]     profile_pull_in;
    logic [ProfileW-1:0]     profile_track;
    logic [EpochMsW-1:0]     epoch_ms;
    logic [BumpW-1:0]        bump_window;
    logic [BumpW-1:0]        bump_count;
    logic [RatioW-1:0]       aid_ratio;
    logic [CarrW-1:0]        carr_word;
    logic [CodeWordW-1:0]    code_word;
    logic [ChipW-1:0]        start_chip;
    logic [CodeFracW-1:0]    start_frac;
    logic [SampleCountW-1:0] start_sample;
  } trk_chan_cfg_t;

  // Sequencer to codegen and corr, one a visit
  typedef struct packed {
    logic [ChannelW-1:0]  channel;
    logic [RunTagW-1:0]   tag;
    logic                 first;
    logic [BlockPosW-1:0] first_sample;
    logic                 tic;
    logic                 last;
  } trk_visit_t;

  typedef struct packed {
    logic signed [CorrW-1:0] i;
    logic signed [CorrW-1:0] q;
  } trk_corr_iq_t;

  typedef struct packed {
    logic signed [IntervalW-1:0] i;
    logic signed [IntervalW-1:0] q;
  } trk_int_iq_t;

  // Corr to sync at a cut, sums indexed by trk_tap_e. The stamp is the low
  // bits of the cycle count when the record was written, for UPDATE_MAX.
  typedef struct packed {
    logic [ChannelW-1:0]        channel;
    logic [RunTagW-1:0]         tag;
    logic [EpochW-1:0]          epoch;
    logic [StampW-1:0]          stamp;
    trk_corr_iq_t [NumTaps-1:0] sums;
  } trk_record_t;

  // Sync to loops, one a coherent interval
  typedef struct packed {
    logic [ChannelW-1:0]       channel;
    logic [RunTagW-1:0]        tag;
    logic [EpochW-1:0]         last_epoch;
    logic [EpochsW-1:0]        epochs;
    logic                      four_quadrant;
    logic [StampW-1:0]         stamp;
    trk_int_iq_t [NumTaps-1:0] sums;
  } trk_interval_t;

  // Loops to corr, held in the pending entry until the cut of target_epoch
  typedef struct packed {
    logic [ChannelW-1:0]  channel;
    logic [RunTagW-1:0]   tag;
    logic [EpochW-1:0]    target_epoch;
    logic [CarrW-1:0]     carr_word;
    logic [CodeWordW-1:0] code_word;
    trk_step_e            step;
    trk_loop_state_e      loop_state;
    logic [Cn0W-1:0]      cn0;
  } trk_update_t;

  // Channel state at the first sample of a TIC block
  typedef struct packed {
    logic                 valid;
    logic [TicIndexW-1:0] tic_index;
    trk_loop_state_e      loop_state;
    logic [Cn0W-1:0]      cn0;
    logic [EpochW-1:0]    epoch;
    logic [ChipW-1:0]     chip;
    logic [CodeFracW-1:0] frac;
    logic [CarrW-1:0]     carr_cycles;
    logic [CarrW-1:0]     carr_phase;
    logic [CarrW-1:0]     carr_word;
    logic [CodeWordW-1:0] code_word;
  } trk_meas_t;

  // Sync to ctrl, one data FIFO entry
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
    logic [EpochW-1:0]   epoch;
    logic [DataBits-1:0] bits;
  } trk_data_word_t;

  function automatic int unsigned rate_lanes(trk_rate_e rate);
    case (rate)
      RATE_20M46: return 20;
      RATE_4M092: return 4;
      default:    return 2;
    endcase
  endfunction

  // Lane datapath of the correlator

  localparam int unsigned LaneCountW = $clog2(NumLanes + 1);
  localparam int unsigned LaneShiftW = $clog2(2 * NumLanes);
  localparam int unsigned LaneChipW = 6;
  localparam int unsigned LanePhaseW = LaneChipW + CodeFracW;
  localparam int unsigned CarrLaneW = LaneChipW + CarrW;
  localparam int unsigned CodeChipW = ChipW + 2;
  localparam int unsigned WindowChips = 7;
  localparam int unsigned ChipStepW = 2;
  localparam int unsigned SectorW = 3;

  // NCO state before a visit's first sample and after its last. The prompt
  // phase is chip x 2^32 + frac. A crossing after the last sample of a visit
  // is left in the state (chip of C or more), and the next visit makes the cut.
  // The chip window starts two chips before the prompt chip with extra_history
  // set, and one chip before it otherwise.
  typedef struct packed {
    logic                        extra_history;
    logic [CarrW-1:0]            carr_cycles;
    logic [CarrW-1:0]            carr_phase;
    logic [CarrW-1:0]            carr_word;
    logic signed [CodeChipW-1:0] code_chip;
    logic [CodeFracW-1:0]        code_frac;
    logic [CodeWordW-1:0]        code_word;
    logic [EpochW-1:0]           epoch;
  } trk_nco_state_t;

  // Visit command of the lanes, given with the visit's first lane word
  typedef struct packed {
    logic [ChannelW-1:0]   channel;
    logic [RunTagW-1:0]    tag;
    logic [LaneCountW-1:0] lanes;
    logic [LaneW-1:0]      skip;
    logic [ChipW-1:0]      code_len;
    logic                  boc;
    logic [OffsetW-1:0]    offset_near;
    logic [OffsetW-1:0]    offset_far;
    trk_nco_state_t        state;
  } trk_lane_visit_t;

  // One lane word, P samples of the block in lanes 0 to P-1
  typedef struct packed {
    logic                             first;
    logic                             last;
    logic [NumLanes-1:0][SampleW-1:0] samples;
  } trk_lane_word_t;

  // Chip i is chip n0 - 1 - extra_history + i of the code, n0 the prompt chip of
  // the clock's first sample
  typedef logic [WindowChips-1:0] trk_chip_window_t;

  // Pending entry as the lanes apply it at a cut
  typedef struct packed {
    logic                 valid;
    logic [CarrW-1:0]     carr_word;
    logic [CodeWordW-1:0] code_word;
    trk_step_e            step;
  } trk_lane_update_t;

  typedef trk_corr_iq_t [NumTaps-1:0] trk_sums_t;

  // Loop arithmetic

  localparam int unsigned CordicInW = 29;
  localparam int unsigned CordicW = 34;
  localparam int unsigned CordicStepW = 4;
  localparam int unsigned CordicShiftW = 5;
  localparam int unsigned NormW = 30;
  localparam int unsigned MagW = 32;
  localparam int unsigned DivW = 34;
  localparam int unsigned QuotientW = 16;
  localparam int unsigned AluW = 72;
  localparam int unsigned MulOperandW = 36;
  localparam int unsigned MulDigitW = 8;
  localparam int unsigned LogW = 13;
  localparam int unsigned WordDeltaW = 33;
  localparam int unsigned SumAbsW = 35;
  localparam int unsigned SumQuadW = 36;
  localparam int unsigned SumPowerW = 63;
  localparam int unsigned Cn0CountW = 8;
  localparam int unsigned Cn0Max = 1023;

  // Loop state of one channel, cleared at start
  typedef struct packed {
    logic signed [LoopStateW-1:0] f1;
    logic signed [LoopStateW-1:0] f2;
    logic signed [LoopStateW-1:0] c2;
    trk_loop_state_e              mode;
    logic [LossCountW-1:0]        loss;
    logic signed [LockW-1:0]      pl;
    logic                         cn0_valid;
    logic [Cn0W-1:0]              cn0;
    logic [SumAbsW-1:0]           sum_abs;
    logic signed [SumQuadW-1:0]   sum_quad;
    logic [SumPowerW-1:0]         sum_power;
    logic [Cn0CountW-1:0]         cn0_count;
    logic [EpochsW-1:0]           cn0_epochs;
    logic                         prev_valid;
    logic [EpochW-1:0]            prev_epoch;
    logic [EpochsW-1:0]           prev_epochs;
    logic signed [AngleW-1:0]     prev_angle;
    logic                         prev_four_quadrant;
    logic [BumpW-1:0]             bump_early;
    logic [BumpW-1:0]             bump_late;
    logic [BumpW-1:0]             bump_seen;
  } trk_loop_chan_t;

  // Channel settings that one update reads
  typedef struct packed {
    logic [ProfileW-1:0]  profile_pull_in;
    logic [ProfileW-1:0]  profile_track;
    logic [EpochMsW-1:0]  epoch_ms;
    logic                 bump_on;
    logic [BumpW-1:0]     bump_window;
    logic [BumpW-1:0]     bump_count;
    logic [RatioW-1:0]    aid_ratio;
    logic [CarrW-1:0]     carr_word;
    logic [CodeWordW-1:0] code_word;
  } trk_loop_cfg_t;

  typedef struct packed {
    logic phase_lock;
    logic loss_of_lock;
  } trk_loop_events_t;

  // Micro-operations of the loop ALU
  typedef enum logic [3:0] {
    UOP_NOP,
    UOP_ADD,
    UOP_SUB,
    UOP_SAT,
    UOP_RSHR,
    UOP_MULK,
    UOP_LG,
    UOP_MUL,
    UOP_DIV,
    UOP_WAIT_P,
    UOP_WAIT_EL,
    UOP_WAIT_ALL,
    UOP_END
  } trk_uop_e;

  typedef enum logic [4:0] {
    SRC_ZERO,
    SRC_T0,
    SRC_T1,
    SRC_T2,
    SRC_F1,
    SRC_F2,
    SRC_C2,
    SRC_DW,
    SRC_PL,
    SRC_SA,
    SRC_SQ,
    SRC_SQ_ABS,
    SRC_SW,
    SRC_SW_K,
    SRC_EP,
    SRC_EF,
    SRC_CODE,
    SRC_LOCK,
    SRC_ME,
    SRC_ML,
    SRC_I_ABS,
    SRC_Q_ABS,
    SRC_Q_SIGN,
    SRC_LOCK_A,
    SRC_LOCK_B_ABS,
    SRC_EPOCHS,
    SRC_CN0_OFFSET
  } trk_src_e;

  typedef enum logic [4:0] {
    DST_NONE,
    DST_T0,
    DST_T1,
    DST_T2,
    DST_NUM,
    DST_DEN,
    DST_F1,
    DST_F2,
    DST_C2,
    DST_DW,
    DST_WORD,
    DST_PL,
    DST_SA,
    DST_SQ,
    DST_SW,
    DST_CODE,
    DST_LOCK
  } trk_dst_e;

  typedef enum logic [2:0] {
    MUL_SAME,
    MUL_MANT,
    MUL_EPOCHS,
    MUL_AID,
    MUL_CN0_SCALE,
    MUL_EPOCH_MS
  } trk_mul_src_e;

  typedef enum logic [1:0] {
    AMT_COEF,
    AMT_PL,
    AMT_16,
    AMT_32
  } trk_amount_e;

  typedef enum logic [2:0] {
    COEF_KP0,
    COEF_KP1,
    COEF_KP2,
    COEF_KF1,
    COEF_KF2,
    COEF_KC0,
    COEF_KC1
  } trk_coef_e;

  typedef enum logic [1:0] {
    WHEN_ALWAYS,
    WHEN_CN0,
    WHEN_ESTIMATE
  } trk_when_e;

  typedef struct packed {
    trk_uop_e     op;
    trk_when_e    when;
    trk_dst_e     dst;
    trk_src_e     a;
    trk_src_e     b;
    trk_mul_src_e mul;
    trk_coef_e    coef;
    trk_amount_e  amount;
  } trk_uop_t;

  // Top-level interfaces between the units

  // Ctrl to codegen, corr, sync and loops, one an accepted start. Each unit
  // keeps what it needs of the configuration and clears the channel's state.
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
    trk_chan_cfg_t       cfg;
  } trk_chan_start_t;

  // Corr to ctrl, at a loop overrun
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
  } trk_corr_status_t;

  // Sync to ctrl, after every taken record that changes the channel's status
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
    logic                bit_sync;
    logic                sec_sync;
    logic                inverted;
    logic                ev_bit_sync;
    logic                ev_sec_sync;
    logic                ev_record_overrun;
  } trk_sync_status_t;

  // Loops to ctrl, after every update
  typedef struct packed {
    logic [ChannelW-1:0]     channel;
    logic [RunTagW-1:0]      tag;
    trk_loop_state_e         mode;
    logic signed [LockW-1:0] pl;
    logic                    cn0_valid;
    logic [Cn0W-1:0]         cn0;
    logic                    ev_phase_lock;
    logic                    ev_loss_of_lock;
  } trk_loop_status_t;

  // APB word access to a code RAM: memory codes and residue tables in
  // codegen, secondary codes in sync. The index is the word offset in the
  // space (slot x words a slot + word).
  typedef enum logic [1:0] {
    CODE_SPACE_MEM     = 2'd0,
    CODE_SPACE_SEC     = 2'd1,
    CODE_SPACE_RESIDUE = 2'd2
  } trk_code_space_e;

  localparam int unsigned CodeIndexW = 11;

  typedef struct packed {
    logic                  write;
    trk_code_space_e       space;
    logic [CodeIndexW-1:0] index;
    logic [ApbDataW-1:0]   wdata;
    logic [3:0]            strb;
  } trk_code_access_t;

  // Ctrl to codegen, an accepted TABLE_BUILD
  typedef struct packed {
    logic             table_id;
    logic [ChipW-1:0] prime;
  } trk_table_build_t;

  typedef struct packed {
    logic             building;
    logic             valid;
    logic [ChipW-1:0] prime;
  } trk_table_status_t;

  // Ctrl's status RAM word of one channel
  typedef struct packed {
    logic [7:0]              loop_overruns;
    logic [7:0]              record_overruns;
    logic                    cn0_valid;
    logic [Cn0W-1:0]         cn0;
    logic signed [LockW-1:0] pl;
    logic                    inverted;
    logic                    sec_sync;
    logic                    bit_sync;
    trk_loop_state_e         mode;
  } trk_ctrl_status_t;

  // Sample input and visit sequencer

  localparam int unsigned BufferWordW = $clog2(VisitClocks);
  localparam int unsigned VisitLead = 12;
  localparam int unsigned WriteBackDelay = 6;

  // Input to seq at a boundary, for the block just completed
  typedef struct packed {
    logic                    valid;
    logic [SampleCountW-1:0] first_sample;
    logic                    tic;
    logic                    bank;
  } trk_block_t;

  // Seq to input, one lane-word read of the sample buffer
  typedef struct packed {
    logic                   valid;
    logic                   bank;
    logic [BufferWordW-1:0] word;
    logic                   first;
    logic                   last;
  } trk_lane_read_t;

  // Seq to the units that own channel state RAMs. A fetch always comes after
  // the write-back of the channel's previous visit, so no forwarding is needed.
  typedef struct packed {
    logic                fetch;
    logic [ChannelW-1:0] fetch_channel;
    logic                write;
    logic [ChannelW-1:0] write_channel;
  } trk_state_access_t;

  // Ctrl to seq, an accepted start
  typedef struct packed {
    logic [ChannelW-1:0]     channel;
    logic [SampleCountW-1:0] start_sample;
  } trk_start_t;

  // Codegen to seq, a finished seek
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
  } trk_seek_done_t;

  // Seq to ctrl when the visits of a block have ended
  typedef struct packed {
    logic [SampleCountW-1:0] first_sample;
    logic                    tic;
  } trk_block_done_t;

  // Input to seq, the first sample of the block in progress once its first
  // strobe has come
  typedef struct packed {
    logic                    valid;
    logic [SampleCountW-1:0] first_sample;
  } trk_block_open_t;

  // Code generator, LFSR sources

  localparam int unsigned LfsrStepsMax = 3;
  localparam int unsigned SeekHistory = 2;
  localparam int unsigned SeekCountW = ChipW + 1;

  // Both registers, their short-cycle counts and the chip index, all at one chip
  typedef struct packed {
    logic [ChipW-1:0] a_state;
    logic [ChipW-1:0] a_count;
    logic [ChipW-1:0] b_state;
    logic [ChipW-1:0] b_count;
    logic [ChipW-1:0] index;
  } trk_lfsr_regs_t;

  // Code state of an LFSR channel between visits. The window holds chips base
  // to base + 6 and the registers stand at chip base + 7. A seek leaves the
  // base two chips before the start chip, which is the start with extra_history
  // set.
  typedef struct packed {
    trk_lfsr_regs_t   regs;
    trk_chip_window_t window;
  } trk_lfsr_state_t;

  typedef struct packed {
    logic [ChipW-1:0] code_len;
    trk_lfsr_cfg_t    a;
    trk_lfsr_cfg_t    b;
  } trk_lfsr_code_t;

  // Ctrl to the seek, one an accepted start of an LFSR channel
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
    trk_lfsr_code_t      code;
    logic [ChipW-1:0]    start_chip;
  } trk_seek_req_t;

  // Seek to the code state RAM, the state of the channel's first visit
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [RunTagW-1:0]  tag;
    trk_lfsr_state_t     state;
  } trk_seek_result_t;

  // Code settings and state of an LFSR channel in the code state RAM
  typedef struct packed {
    trk_lfsr_code_t  code;
    trk_lfsr_state_t state;
  } trk_lfsr_body_t;

  // Code generator, Weil and memory-code sources

  localparam int unsigned StreamChips = 48;
  localparam int unsigned StreamCountW = 6;
  localparam int unsigned ChunkChips = 16;
  localparam int unsigned ChunkLenW = 5;
  localparam int unsigned StreamAddrW = 12;
  localparam int unsigned StreamStepsMax = 2;
  localparam int unsigned ResidueWordW = 16;
  localparam int unsigned ResidueAddrW = 10;
  localparam int unsigned InsertChips = 7;
  localparam logic [InsertChips-1:0] WeilInsert = 7'b0010110;
  localparam int unsigned CodeBodyW = 241;

  // Settings of a Weil or memory-code channel
  typedef struct packed {
    logic                weil;
    trk_weil_mode_e      weil_mode;
    logic                weil_table;
    logic [MemSlotW-1:0] mem_slot;
    logic [ChipW-1:0]    code_len;
    logic [ChipW-1:0]    weil_index;
    logic [ChipW-1:0]    weil_pos;
  } trk_stream_code_t;

  // One chip stream: the chips read ahead, chip 0 first, and the code chip and
  // table index of the next read. A Weil code has two streams (index k and
  // k + w), a memory code uses the first alone.
  typedef struct packed {
    logic [StreamChips-1:0]  chips;
    logic [StreamCountW-1:0] count;
    logic [ChipW-1:0]        chip;
    logic [ChipW-1:0]        index;
  } trk_stream_state_t;

  typedef struct packed {
    trk_stream_code_t        code;
    trk_stream_state_t [1:0] streams;
  } trk_stream_body_t;

  // Code state RAM word of a channel. The start writes the start chip and the
  // settings, the seek and every visit's write-back the state.
  typedef struct packed {
    logic                 stream;
    logic [ChipW-1:0]     start_chip;
    logic [CodeBodyW-1:0] body;
  } trk_code_entry_t;

  // Epoch processing

  localparam int unsigned MaxBitEpochs = 20;
  localparam int unsigned SecPosW = $clog2(SecChips);
  localparam int unsigned SecCountW = $clog2(SecWindowMax);
  localparam int unsigned BitSumW = CorrW + SecPosW;
  localparam int unsigned WordBitsW = $clog2(DataBits);
  localparam int unsigned SecCodeWords = SecSlots * SecChips / ApbDataW;
  localparam int unsigned HistBinsW = MaxBitEpochs * HistW;
  localparam int unsigned OpenSumsW = NumTaps * 2 * IntervalW;

  // Channel settings that sync keeps from the start
  typedef struct packed {
    logic [RunTagW-1:0]    tag;
    trk_component_e        component;
    logic [BitLenW-1:0]    bit_len;
    logic [EpochsW-1:0]    coh_epochs;
    logic [HistW-1:0]      bit_count;
    logic [HistW-1:0]      bit_margin;
    logic [SecLenW-1:0]    sec_len;
    logic [SecSlotW-1:0]   sec_slot;
    logic [SecErrorsW-1:0] sec_errors;
  } trk_sync_cfg_t;

  typedef struct packed {
    logic [OpenSumsW-HistBinsW-1:0]     spare;
    logic [MaxBitEpochs-1:0][HistW-1:0] counts;
  } trk_sync_hist_t;

  // The histogram lives only until bit sync and the open interval only from
  // then on, so the two share the same bits of the state word
  typedef union packed {
    trk_int_iq_t [NumTaps-1:0] sums;
    trk_sync_hist_t            hist;
  } trk_sync_open_t;

  // Sync state RAM word of a channel. Before bit sync, pos is the epoch count
  // modulo the bit length, which indexes the histogram.
  typedef struct packed {
    trk_sync_cfg_t             cfg;
    logic                      prev_valid;
    logic [EpochW-1:0]         prev_epoch;
    logic                      prev_sign;
    logic                      aligned;
    logic [SecPosW-1:0]        pos;
    logic [EpochsW-1:0]        coh_pos;
    logic                      bit_sync;
    logic                      sec_sync;
    logic                      inverted;
    logic                      declared;
    logic [HistW-1:0]          hist_max;
    logic [BitLenW-1:0]        hist_best;
    logic [HistW-1:0]          hist_second;
    logic                      bit_open;
    logic signed [BitSumW-1:0] bit_sum;
    logic [DataBits-1:0]       word;
    logic [WordBitsW-1:0]      word_bits;
    logic [EpochsW-1:0]        open_epochs;
    trk_sync_open_t            open;
    logic [SecWindowMax-1:0]   window;
    logic [SecCountW-1:0]      window_count;
  } trk_sync_chan_t;

  localparam int unsigned SecWordAddrW = $clog2(SecCodeWords);
  localparam int unsigned SecSlotWordsW = SecWordAddrW - SecSlotW;

  // Sign window handed to the matcher, newest sign in bit 0. The length is
  // kept as Ns - 1 so that the entry and its result fill one 64-bit word.
  typedef struct packed {
    logic [SecErrorsW-1:0]   errors;
    logic [SecSlotW-1:0]     slot;
    logic [SecPosW-1:0]      len_minus_one;
    logic [SecWindowMax-1:0] window;
  } trk_sync_snap_t;

  // Matcher result, with pos of the snapshot's newest sign when found
  typedef struct packed {
    logic               inverted;
    logic [SecPosW-1:0] last_pos;
    logic               found;
  } trk_sync_result_t;

  typedef struct packed {
    trk_sync_result_t result;
    trk_sync_snap_t   snap;
  } trk_sync_search_t;

endpackage

/* verilator lint_on UNUSEDPARAM */
