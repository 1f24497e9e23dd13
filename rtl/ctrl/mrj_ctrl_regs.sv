// APB slave and register file of the control unit
//
// Every transfer is decoded in the first cycle we see psel, normally the
// setup phase, and answered from registers in the next cycle, so plain
// registers need no wait state and every APB output is a flop. Pushes wait
// for the queue checks, and MEMCODE and RESIDUE accesses are forwarded to
// codegen over mem_req, and every request, a write too, waits for its
// response. A MEMCODE write with partial strobes is done as a read, a merge
// and a write. Side effects of a write happen in the cycle the
// transfer completes.

`include "mrj_assert.svh"

module mrj_ctrl_regs
  import mrj_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic        [ApbAddrW-1:0] paddr_i,
    input  logic        [ApbDataW-1:0] pwdata_i,
    input  logic        [         3:0] pstrb_i,
    output logic                       pready_o,
    output logic        [ApbDataW-1:0] prdata_o,
    output logic                       pslverr_o,
    output logic                       irq_o,
    output job_desc_t                  stage_o,
    output logic                       push_start_o,
    input  logic                       push_done_i,
    input  err_e                       push_err_i,
    output logic                       flush_o,
    input  logic        [         3:0] flushed_i,
    output logic                       abort_o,
    output logic                       pop_o,
    output logic                       cap_start_o,
    output logic        [ CapLenW-1:0] cap_len_o,
    output logic                       hold_start_o,
    input  logic        [         3:0] queue_count_i,
    input  logic        [         2:0] result_count_i,
    input  logic                       job_running_i,
    input  logic                       mem_used_i,
    input  logic                       weil_running_i,
    input  logic                       result_write_i,
    input  result_t                    result_i,
    input  cap_status_t                cap_status_i,
    input  logic        [   ChipW-1:0] table_prime_i,
    input  logic                       table_valid_i,
    input  logic                       table_building_i,
    output logic                       mem_req_valid_o,
    input  logic                       mem_req_ready_i,
    output mem_req_t                   mem_req_o,
    input  logic                       mem_rsp_valid_i,
    input  logic        [        31:0] mem_rsp_rdata_i
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned NumStage = 26;
  // The staging array is padded to a power of two so that no index can pass
  // its end; the padding is never written and stays zero
  localparam int unsigned StageSlots = 2 ** $clog2(NumStage);
  localparam logic [31:0] IdValue = 32'h4D52_4A31;
  localparam logic [31:0] BuildValue = {8'(CapAddrW), 8'(MaxSegs), 16'(NumBranches)};

  // Word addresses
  localparam logic [WordAddrW-1:0] AddrId = 'h000;
  localparam logic [WordAddrW-1:0] AddrBuild = 'h001;
  localparam logic [WordAddrW-1:0] AddrCtrl = 'h002;
  localparam logic [WordAddrW-1:0] AddrStatus = 'h003;
  localparam logic [WordAddrW-1:0] AddrIrqStatus = 'h004;
  localparam logic [WordAddrW-1:0] AddrIrqEnable = 'h005;
  localparam logic [WordAddrW-1:0] AddrErrCode = 'h006;
  localparam logic [WordAddrW-1:0] AddrFlushCount = 'h007;
  localparam logic [WordAddrW-1:0] AddrCapLen = 'h008;
  localparam logic [WordAddrW-1:0] AddrCapTag = 'h009;
  localparam logic [WordAddrW-1:0] AddrCapCount = 'h00A;
  localparam logic [WordAddrW-1:0] AddrSampleCount = 'h00B;
  localparam logic [WordAddrW-1:0] AddrTablePrime = 'h00C;
  localparam logic [WordAddrW-1:0] AddrStageFirst = 'h010;
  localparam logic [WordAddrW-1:0] AddrResInfo = 'h040;
  localparam logic [WordAddrW-1:0] AddrResNoise = 'h041;
  localparam logic [WordAddrW-1:0] AddrResCycles = 'h042;
  localparam logic [WordAddrW-1:0] AddrPeakFirst = 'h043;
  localparam logic [WordAddrW-1:0] AddrPeakLast = 'h04A;
  localparam logic [WordAddrW-1:0] AddrMemCode = 'h200;
  localparam logic [WordAddrW-1:0] AddrResidue = 'h400;
  localparam int unsigned MemCodeWords = MemCodeChips / 32;
  localparam int unsigned ResidueWords = 512;

  // CTRL command bits
  localparam int unsigned CmdPush = 0;
  localparam int unsigned CmdAbort = 1;
  localparam int unsigned CmdFlush = 2;
  localparam int unsigned CmdCapture = 3;
  localparam int unsigned CmdPop = 4;

  // IRQ_STATUS bits
  localparam int unsigned IrqResult = 0;
  localparam int unsigned IrqCaptureDone = 1;
  localparam int unsigned IrqError = 2;
  localparam int unsigned IrqW = 3;

  localparam logic [31:0] StageMask[StageSlots] = '{
      32'h0000_FFFF,  // JOB_TAG
      32'h0000_003F,  // JOB_MODE
      32'h0000_3FFF,  // CODE_LEN
      32'h0000_3FFF,  // LFSR_A_TAPS
      32'h0000_3FFF,  // LFSR_A_INIT
      32'h0000_3FFF,  // LFSR_A_OUT
      32'h0000_3FFF,  // LFSR_A_SHORT
      32'h0000_3FFF,  // LFSR_B_TAPS
      32'h0000_3FFF,  // LFSR_B_INIT
      32'h0000_3FFF,  // LFSR_B_OUT
      32'h0000_3FFF,  // LFSR_B_SHORT
      32'h0000_3FFF,  // WEIL_PRIME
      32'h0000_3FFF,  // WEIL_INDEX
      32'h0000_3FFF,  // WEIL_POS
      32'h037F_1FFF,  // SEGMENTS
      32'h0000_00FF,  // REPEATS
      32'h0000_FFFF,  // WINDOW_OFFSET
      32'hFFFF_FFFF,  // CARR_START
      32'hFFFF_FFFF,  // CARR_STEP
      32'hFFFF_FFFF,  // CODE_START
      32'hFFFF_FFFF,  // CODE_STEP
      32'h0000_7F7F,  // FREQ
      32'h7FFF_7FFF,  // PHASE
      32'h0000_1F0F,  // SHIFTS
      32'h0000_3FFF,  // EXCLUSION
      32'hFFFF_FFFF,  // THRESH
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_RESP,
    APB_PUSH,
    APB_MEM_READ,
    APB_MEM_WAIT,
    APB_MEM_MERGE,
    APB_MEM_WRITE,
    APB_MEM_WDONE
  } apb_state_e;

  typedef enum logic [3:0] {
    OP_NONE,
    OP_WRITE,
    OP_PUSH,
    OP_ABORT,
    OP_FLUSH,
    OP_CAPTURE,
    OP_POP,
    OP_MEM_READ,
    OP_MEM_WRITE
  } op_e;

  // Registers
  logic [31:0] stage_q[StageSlots];
  logic [16:0] cap_len_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  err_e err_code_q;
  logic [3:0] flush_count_q;
  logic irq_q;
  logic cap_valid_seen_q;

  // Decode of the current address
  logic [WordAddrW-1:0] word;
  logic is_stage;
  logic is_peak;
  logic is_mem_code;
  logic is_residue;
  logic [$clog2(NumStage)-1:0] stage_index;

  assign word = paddr_i[ApbAddrW-1:2];
  assign is_stage = (word >= AddrStageFirst) && (word < AddrStageFirst + WordAddrW'(NumStage));
  assign is_peak = (word >= AddrPeakFirst) && (word <= AddrPeakLast);
  assign is_mem_code = (word >= AddrMemCode) && (word < AddrMemCode + WordAddrW'(MemCodeWords));
  assign is_residue = (word >= AddrResidue) && (word < AddrResidue + WordAddrW'(ResidueWords));
  assign stage_index = $bits(stage_index)'(word - AddrStageFirst);

  // Read data
  logic [31:0] read_data;
  logic read_mapped;
  logic read_only;
  logic [31:0] status_word;
  logic [31:0] peak_word;
  logic [2:0] peak_index;
  peak_t peak;
  result_t head;

  assign head = result_count_i != '0 ? result_i : '0;
  assign peak_index = 3'(word - AddrPeakFirst);
  assign peak = head.nc.peaks[peak_index[2:1]];

  always_comb begin
    if (!peak_index[0]) begin
      peak_word = {peak.valid, 15'b0, peak.value};
    end else begin
      peak_word = {1'b0, peak.point, 1'b0, peak.bin, 1'b0, peak.phase};
    end
  end

  assign status_word = {
    18'b0,
    result_count_i != '0,
    32'(queue_count_i) == QueueDepth,
    table_building_i,
    cap_status_i.valid,
    cap_status_i.busy,
    job_running_i,
    1'b0,
    result_count_i,
    queue_count_i
  };

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    read_only   = 1'b1;
    if (is_stage) begin
      read_data = stage_q[stage_index];
      read_only = 1'b0;
    end else if (is_peak) begin
      read_data = peak_word;
    end else begin
      unique case (word)
        AddrId:          read_data = IdValue;
        AddrBuild:       read_data = BuildValue;
        AddrCtrl:        read_only = 1'b0;
        AddrStatus:      read_data = status_word;
        AddrIrqStatus: begin
          read_data = 32'(irq_status_q);
          read_only = 1'b0;
        end
        AddrIrqEnable: begin
          read_data = 32'(irq_enable_q);
          read_only = 1'b0;
        end
        AddrErrCode:     read_data = 32'(err_code_q);
        AddrFlushCount:  read_data = 32'(flush_count_q);
        AddrCapLen: begin
          read_data = 32'(cap_len_q);
          read_only = 1'b0;
        end
        AddrCapTag:      read_data = cap_status_i.time_tag;
        AddrCapCount:    read_data = 32'(cap_status_i.length);
        AddrSampleCount: read_data = cap_status_i.sample_count;
        AddrTablePrime:  read_data = {table_valid_i, 17'b0, table_prime_i};
        AddrResInfo: begin
          read_data = {
            result_count_i != '0,
            9'b0,
            head.nc.saturated,
            head.nc.detected,
            1'b0,
            head.status,
            head.tag
          };
        end
        AddrResNoise:    read_data = head.nc.noise;
        AddrResCycles:   read_data = head.cycles;
        default:         read_mapped = 1'b0;
      endcase
    end
  end

  // Transfer decode
  logic [4:0] command;
  logic one_command;
  logic cap_len_bad;
  op_e op_now;
  err_e err_now;

  assign command = pwdata_i[4:0];
  assign one_command = (command != '0) && ((command & (command - 5'd1)) == '0);
  assign cap_len_bad = (cap_len_q == '0) || (32'(cap_len_q) > CapSamples);

  always_comb begin
    op_now  = OP_NONE;
    err_now = ERR_NONE;
    if (is_mem_code) begin
      if (mem_used_i) begin
        err_now = ERR_MEMCODE_USED;
      end else begin
        op_now = pwrite_i ? OP_MEM_WRITE : OP_MEM_READ;
      end
    end else if (is_residue) begin
      if (pwrite_i) begin
        err_now = ERR_READ_ONLY;
      end else if (table_building_i || weil_running_i) begin
        err_now = ERR_TABLE_BUSY;
      end else begin
        op_now = OP_MEM_READ;
      end
    end else if (!read_mapped) begin
      err_now = ERR_UNMAPPED;
    end else if (pwrite_i && read_only) begin
      err_now = ERR_READ_ONLY;
    end else if (pwrite_i && word == AddrCtrl) begin
      if (pstrb_i[0]) begin
        if (!one_command) begin
          err_now = ERR_FIELD;
        end else if (command[CmdPush]) begin
          op_now = OP_PUSH;
        end else if (command[CmdAbort]) begin
          op_now = OP_ABORT;
        end else if (command[CmdFlush]) begin
          op_now = OP_FLUSH;
        end else if (command[CmdCapture]) begin
          if (job_running_i || cap_status_i.busy) begin
            err_now = ERR_BUSY;
          end else if (cap_len_bad) begin
            err_now = ERR_FIELD;
          end else begin
            op_now = OP_CAPTURE;
          end
        end else if (command[CmdPop]) begin
          if (result_count_i == '0) begin
            err_now = ERR_RESULT_EMPTY;
          end else begin
            op_now = OP_POP;
          end
        end
      end
    end else if (pwrite_i) begin
      op_now = OP_WRITE;
    end
  end

  // Transfer sequence
  apb_state_e state_d, state_q;
  op_e op_d, op_q;
  err_e err_d, err_q;
  logic [31:0] rdata_d, rdata_q;
  logic [31:0] wdata_d, wdata_q;
  logic [31:0] mem_data_q;
  logic [8:0] mem_word_d, mem_word_q;
  mem_sel_e mem_sel_d, mem_sel_q;
  logic [31:0] byte_mask;

  assign byte_mask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};

  always_comb begin
    state_d    = state_q;
    op_d       = op_q;
    err_d      = err_q;
    rdata_d    = rdata_q;
    wdata_d    = wdata_q;
    mem_word_d = mem_word_q;
    mem_sel_d  = mem_sel_q;

    unique case (state_q)
      APB_IDLE: begin
        if (psel_i) begin
          op_d       = op_now;
          err_d      = err_now;
          rdata_d    = (!pwrite_i && err_now == ERR_NONE) ? read_data : '0;
          wdata_d    = pwdata_i;
          mem_sel_d  = is_residue ? MEM_RESIDUE : MEM_CODE;
          mem_word_d = is_residue ? 9'(word - AddrResidue) : 9'(word - AddrMemCode);
          unique case (op_now)
            OP_PUSH:     state_d = APB_PUSH;
            OP_MEM_READ: state_d = APB_MEM_READ;
            OP_MEM_WRITE: begin
              if (pstrb_i == '0) begin
                state_d = APB_RESP;
              end else if (pstrb_i == '1) begin
                state_d = APB_MEM_WRITE;
              end else begin
                state_d = APB_MEM_READ;
              end
            end
            default:     state_d = APB_RESP;
          endcase
        end
      end

      APB_PUSH: begin
        if (push_done_i) begin
          err_d   = push_err_i;
          state_d = APB_RESP;
        end
      end

      APB_MEM_READ: begin
        if (mem_req_ready_i) begin
          state_d = APB_MEM_WAIT;
        end
      end

      APB_MEM_WAIT: begin
        if (mem_rsp_valid_i) begin
          state_d = (op_q == OP_MEM_WRITE) ? APB_MEM_MERGE : APB_RESP;
        end
      end

      APB_MEM_MERGE: begin
        wdata_d = (pwdata_i & byte_mask) | (mem_data_q & ~byte_mask);
        state_d = APB_MEM_WRITE;
      end

      APB_MEM_WRITE: begin
        if (mem_req_ready_i) begin
          state_d = APB_MEM_WDONE;
        end
      end

      APB_MEM_WDONE: begin
        if (mem_rsp_valid_i) begin
          state_d = APB_RESP;
        end
      end

      APB_RESP: begin
        state_d = APB_IDLE;
        op_d    = OP_NONE;
      end

      default: state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APB_IDLE;
      op_q    <= OP_NONE;
      err_q   <= ERR_NONE;
    end else begin
      state_q <= state_d;
      op_q    <= op_d;
      err_q   <= err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    rdata_q    <= rdata_d;
    wdata_q    <= wdata_d;
    mem_word_q <= mem_word_d;
    mem_sel_q  <= mem_sel_d;
    if (state_q == APB_MEM_WAIT && mem_rsp_valid_i) begin
      mem_data_q <= mem_rsp_rdata_i;
    end
  end

  logic done;
  logic accepted;

  assign done = (state_q == APB_RESP);
  assign accepted = done && (err_q == ERR_NONE);

  assign pready_o = done;
  assign pslverr_o = done && (err_q != ERR_NONE);
  assign prdata_o = (op_q == OP_MEM_READ && err_q == ERR_NONE) ? mem_data_q : rdata_q;

  assign push_start_o = (state_q == APB_IDLE) && psel_i && (op_now == OP_PUSH);
  assign abort_o = accepted && (op_q == OP_ABORT);
  assign flush_o = accepted && (op_q == OP_FLUSH);
  assign pop_o = accepted && (op_q == OP_POP);
  assign cap_start_o = accepted && (op_q == OP_CAPTURE);
  assign cap_len_o = CapLenW'(cap_len_q);

  // A job must not start between the checks of a capture or window access
  // and its completion, or both could run at once.
  assign hold_start_o = ((state_q == APB_IDLE) && psel_i &&
                         (op_now == OP_CAPTURE || op_now == OP_MEM_READ || op_now == OP_MEM_WRITE)) ||
                        ((state_q != APB_IDLE) &&
                         (op_q == OP_CAPTURE || op_q == OP_MEM_READ || op_q == OP_MEM_WRITE));

  assign mem_req_valid_o = (state_q == APB_MEM_READ) || (state_q == APB_MEM_WRITE);
  assign mem_req_o = '{
          sel: mem_sel_q,
          write: (state_q == APB_MEM_WRITE),
          word: mem_word_q,
          wdata: wdata_q
      };

  // Register writes
  logic write_reg;
  logic [IrqW-1:0] irq_set;

  assign write_reg = accepted && (op_q == OP_WRITE);
  assign irq_set[IrqResult] = result_write_i;
  assign irq_set[IrqCaptureDone] = cap_status_i.valid && !cap_valid_seen_q;
  assign irq_set[IrqError] = done && (err_q != ERR_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < StageSlots; i++) begin
        stage_q[i] <= '0;
      end
      cap_len_q        <= '0;
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      err_code_q       <= ERR_NONE;
      flush_count_q    <= '0;
      irq_q            <= 1'b0;
      cap_valid_seen_q <= 1'b0;
    end else begin
      if (write_reg && is_stage) begin
        stage_q[stage_index] <= ((stage_q[stage_index] & ~byte_mask) | (pwdata_i & byte_mask)) &
                                StageMask[stage_index];
      end
      if (write_reg && word == AddrCapLen) begin
        cap_len_q <= 17'(({15'b0, cap_len_q} & ~byte_mask) | (pwdata_i & byte_mask));
      end
      if (write_reg && word == AddrIrqEnable && pstrb_i[0]) begin
        irq_enable_q <= pwdata_i[IrqW-1:0];
      end

      // Set wins over a clear in the same cycle
      if (write_reg && word == AddrIrqStatus && pstrb_i[0]) begin
        irq_status_q <= (irq_status_q & ~pwdata_i[IrqW-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (done && err_q != ERR_NONE) begin
        err_code_q <= err_q;
      end
      if (flush_o) begin
        flush_count_q <= flushed_i;
      end
      irq_q            <= |(irq_status_q & irq_enable_q);
      cap_valid_seen_q <= cap_status_i.valid;
    end
  end

  assign irq_o = irq_q;

  // Staged descriptor
  assign stage_o = '{
          tag: stage_q[0][15:0],
          code_src: code_src_e'(stage_q[1][1:0]),
          subcarrier: subcarrier_e'(stage_q[1][3:2]),
          scpc: stage_q[1][4],
          weil_mode: weil_mode_e'(stage_q[1][5]),
          code_len: stage_q[2][ChipW-1:0],
          lfsr_a: '{
              taps: stage_q[3][ChipW-1:0],
              init: stage_q[4][ChipW-1:0],
              out_mask: stage_q[5][ChipW-1:0],
              short_len: stage_q[6][ChipW-1:0]
          },
          lfsr_b: '{
              taps: stage_q[7][ChipW-1:0],
              init: stage_q[8][ChipW-1:0],
              out_mask: stage_q[9][ChipW-1:0],
              short_len: stage_q[10][ChipW-1:0]
          },
          weil_prime: stage_q[11][ChipW-1:0],
          weil_index: stage_q[12][ChipW-1:0],
          weil_pos: stage_q[13][ChipW-1:0],
          seg_len: stage_q[14][SegLenW-1:0],
          seg_count: stage_q[14][16+:SegCountW],
          fft_size: fft_size_e'(stage_q[14][25:24]),
          repeats: stage_q[15][RepeatW-1:0],
          window_offset: stage_q[16][15:0],
          carr_start: stage_q[17],
          carr_step: stage_q[18],
          code_start: stage_q[19],
          code_step: stage_q[20],
          freq_count: stage_q[21][PointW-1:0],
          freq_step_bins: stage_q[21][8+:PointW],
          phase_start: stage_q[22][PhaseW-1:0],
          phase_count: stage_q[22][16+:PhaseW],
          coh_shift: stage_q[23][3:0],
          nc_shift: stage_q[23][12:8],
          excl_phase: stage_q[24][7:0],
          excl_bin: stage_q[24][13:8],
          thresh_pn: stage_q[25][15:0],
          thresh_12: stage_q[25][31:16]
      };

  `MRJ_ASSERT(AccessPhaseAtDone, done |-> psel_i && penable_i)
  `MRJ_ASSERT(AddrStableInTransfer, state_q != APB_IDLE |-> $stable(paddr_i) && $stable(pwrite_i))
  `MRJ_ASSERT_STABLE(MemReqStable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `MRJ_ASSERT(NoStrayResponse,
              mem_rsp_valid_i |-> state_q == APB_MEM_WAIT || state_q == APB_MEM_WDONE)
  `MRJ_ASSERT(OneCommand, $onehot0({push_start_o, abort_o, flush_o, pop_o, cap_start_o}))
  `MRJ_ASSERT_KNOWN(PreadyKnown, pready_o)
  `MRJ_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
