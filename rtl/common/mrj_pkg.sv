// Shared parameters, types and helpers of the acquisition engine

`ifndef MRJ_BRANCHES
`define MRJ_BRANCHES 256
`endif
`ifndef MRJ_MAX_SEGS
`define MRJ_MAX_SEGS 64
`endif
`ifndef MRJ_CAP_SAMPLES
`define MRJ_CAP_SAMPLES 65536
`endif

package mrj_pkg;

  // Build size
  localparam int unsigned NumBranches = `MRJ_BRANCHES;
  localparam int unsigned MaxSegs = `MRJ_MAX_SEGS;
  localparam int unsigned CapSamples = `MRJ_CAP_SAMPLES;

  localparam int unsigned NumLanes = 8;
  localparam int unsigned NumRows = NumBranches / NumLanes;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned MaxFft = 64;
  localparam int unsigned BranchW = $clog2(NumBranches);
  localparam int unsigned BranchCountW = BranchW + 1;
  localparam int unsigned RowW = $clog2(NumRows);
  localparam int unsigned CapAddrW = $clog2(CapSamples);
  localparam int unsigned CapLenW = CapAddrW + 1;

  // Coherent banks: 16-bit entries, eight per branch in every bank
  localparam int unsigned BankDepth = NumBranches * 8;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  // Noncoherent RAM: two cells a word, 32 words per branch
  localparam int unsigned NcWords = NumBranches * MaxFft / 2;
  localparam int unsigned NcAddrW = $clog2(NcWords);

  // Sample and datapath widths
  localparam int unsigned SampleW = 4;
  localparam int unsigned MixW = 5;
  localparam int unsigned AccW = 17;
  localparam int unsigned CohW = 8;
  localparam int unsigned FftW = 16;
  localparam int unsigned FftExpW = 3;
  localparam int unsigned FftPosW = 6;
  localparam int unsigned CellW = 16;
  localparam int unsigned StepW = 2;

  // Shift line
  localparam int unsigned LineStages = 2 * NumBranches;
  localparam int unsigned PrefillQuarters = LineStages;

  // Code and job field widths
  localparam int unsigned ChipW = 14;
  localparam int unsigned PhaseW = 15;
  localparam int unsigned SegLenW = 13;
  localparam int unsigned SegCountW = 7;
  localparam int unsigned RepeatW = 8;
  localparam int unsigned PointW = 7;
  localparam int unsigned BinW = 7;
  localparam int unsigned TagW = 16;
  localparam int unsigned ThreshW = 16;
  localparam int unsigned NoiseW = 32;
  localparam int unsigned CycleW = 32;
  localparam int unsigned NumPeaks = 4;

  // Limits checked at push
  localparam int unsigned MinSegLen = 32;
  localparam int unsigned MaxSegLen = 4096;
  localparam int unsigned MemCodeChips = 4096;
  localparam int unsigned ResidueEntries = 16384;
  localparam logic [31:0] CodeWordMax = 32'hC000_0000;
  localparam logic [31:0] ScpcCodeWordMax = 32'h6000_0000;

  // Queue and result FIFO
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned ResultDepth = 4;

  // APB
  localparam int unsigned ApbAddrW = 13;
  localparam int unsigned ApbDataW = 32;

  typedef enum logic [1:0] {
    CODE_LFSR   = 2'd0,
    CODE_WEIL   = 2'd1,
    CODE_MEMORY = 2'd2
  } code_src_e;

  typedef enum logic [1:0] {
    SUB_NONE   = 2'd0,
    SUB_SINE   = 2'd1,
    SUB_COSINE = 2'd2
  } subcarrier_e;

  typedef enum logic {
    WEIL_INSERT   = 1'b0,
    WEIL_TRUNCATE = 1'b1
  } weil_mode_e;

  typedef enum logic [1:0] {
    FFT_16 = 2'd0,
    FFT_32 = 2'd1,
    FFT_64 = 2'd2
  } fft_size_e;

  typedef enum logic [2:0] {
    STATUS_DONE       = 3'd0,
    STATUS_ABORTED    = 3'd1,
    STATUS_BAD_WINDOW = 3'd2,
    STATUS_NO_CAPTURE = 3'd3
  } status_e;

  // Refusal reasons reported in ERR_CODE
  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_QUEUE_FULL   = 4'd1,
    ERR_FIELD        = 4'd2,
    ERR_CODE_STEP    = 4'd3,
    ERR_BUSY         = 4'd4,
    ERR_MEMCODE_USED = 4'd5,
    ERR_UNMAPPED     = 4'd6,
    ERR_READ_ONLY    = 4'd7,
    ERR_TABLE_BUSY   = 4'd8,
    ERR_RESULT_EMPTY = 4'd9
  } err_e;

  typedef struct packed {
    logic [ChipW-1:0] taps;
    logic [ChipW-1:0] init;
    logic [ChipW-1:0] out_mask;
    logic [ChipW-1:0] short_len;
  } lfsr_cfg_t;

  // Job descriptor, static while the job runs
  typedef struct packed {
    logic [TagW-1:0]      tag;
    code_src_e            code_src;
    subcarrier_e          subcarrier;
    logic                 scpc;
    weil_mode_e           weil_mode;
    logic [ChipW-1:0]     code_len;
    lfsr_cfg_t            lfsr_a;
    lfsr_cfg_t            lfsr_b;
    logic [ChipW-1:0]     weil_prime;
    logic [ChipW-1:0]     weil_index;
    logic [ChipW-1:0]     weil_pos;
    logic [SegLenW-1:0]   seg_len;
    logic [SegCountW-1:0] seg_count;
    fft_size_e            fft_size;
    logic [RepeatW-1:0]   repeats;
    logic [15:0]          window_offset;
    logic [31:0]          carr_start;
    logic [31:0]          carr_step;
    logic [31:0]          code_start;
    logic [31:0]          code_step;
    logic [PointW-1:0]    freq_count;
    logic [PointW-1:0]    freq_step_bins;
    logic [PhaseW-1:0]    phase_start;
    logic [PhaseW-1:0]    phase_count;
    logic [3:0]           coh_shift;
    logic [4:0]           nc_shift;
    logic [7:0]           excl_phase;
    logic [5:0]           excl_bin;
    logic [ThreshW-1:0]   thresh_pn;
    logic [ThreshW-1:0]   thresh_12;
  } job_desc_t;

  // Front-end pass command (capture, wipeoff, codegen, corr)
  typedef struct packed {
    logic              seek;
    logic              first_window;
    logic [PhaseW-1:0] group_phase;
    logic [31:0]       carr_word;
    logic [31:0]       code_word;
    subcarrier_e       subcarrier;
    logic [15:0]       window_start;
  } pass_cmd_t;

  // Back-end slot command (corr reader)
  typedef struct packed {logic last_of_job;} slot_cmd_t;

  // Back-end block command (noncoh), one per pass
  typedef struct packed {
    logic                    first_pass;
    logic                    last_pass;
    logic                    last_block;
    logic                    guard_low;
    logic                    guard_high;
    logic [PointW-1:0]       point;
    logic [PhaseW-1:0]       group_phase;
    logic [BranchCountW-1:0] valid_branches;
  } blk_cmd_t;

  // Replayed sample, capture to wipeoff
  typedef struct packed {
    logic                       valid;
    logic [SampleW-1:0] sample;
    logic                       seg_last;
    logic                       pass_last;
  } rep_t;

  // Mixed sample, wipeoff to corr
  typedef struct packed {
    logic                   valid;
    logic signed [MixW-1:0] i;
    logic signed [MixW-1:0] q;
    logic                   seg_last;
    logic                   pass_last;
  } mix_t;

  // Reader to FFT, one point
  typedef struct packed {
    logic signed [CohW-1:0] re;
    logic signed [CohW-1:0] im;
    logic [BranchW-1:0]     branch;
    logic [FftExpW-1:0]     exp;
    logic                   first;
    logic                   last;
    logic                   pass_last;
  } fft_in_t;

  // FFT to noncoh, one output point in bit-reversed order
  typedef struct packed {
    logic signed [FftW-1:0] re;
    logic signed [FftW-1:0] im;
    logic [FftPosW-1:0]     pos;
    logic [BranchW-1:0]     branch;
    logic [FftExpW-1:0]     exp;
    logic                   last;
    logic                   pass_last;
  } fft_out_t;

  typedef struct packed {
    logic                   valid;
    logic [CellW-1:0]       value;
    logic [PointW-1:0]      point;
    logic signed [BinW-1:0] bin;
    logic [PhaseW-1:0]      phase;
  } peak_t;

  // Noncoh to ctrl at job end
  typedef struct packed {
    peak_t [NumPeaks-1:0] peaks;
    logic [NoiseW-1:0]    noise;
    logic                 detected;
    logic                 saturated;
  } nc_result_t;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    status_e           status;
    nc_result_t        nc;
    logic [CycleW-1:0] cycles;
  } result_t;

  // Capture status, capture to ctrl
  typedef struct packed {
    logic               busy;
    logic               valid;
    logic [CapLenW-1:0] length;
    logic [31:0]        time_tag;
    logic [31:0]        sample_count;
  } cap_status_t;

  // APB window access to the code memories, ctrl to codegen
  typedef enum logic {
    MEM_CODE    = 1'b0,
    MEM_RESIDUE = 1'b1
  } mem_sel_e;

  typedef struct packed {
    mem_sel_e    sel;
    logic        write;
    logic [8:0]  word;
    logic [31:0] wdata;
  } mem_req_t;

  function automatic int unsigned fft_points(fft_size_e size);
    case (size)
      FFT_16:  return 16;
      FFT_32:  return 32;
      default: return 64;
    endcase
  endfunction

endpackage
