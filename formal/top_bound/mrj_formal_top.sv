// Top-level harness: a small job ends with a result within JobBound cycles of
// its start, and an aborted job within AbortBound cycles of the abort access.
// An APB driver stages one job of one group and one point (M = 32, L segments,
// N = 16, R repeats) over a capture of exactly its window, with samples of any
// value every cycle, and may abort the job at any cycle it chooses.

`include "mrj_formal.svh"

module mrj_formal_top
  import mrj_pkg::*;
#(
    parameter int unsigned SegCount   = 1,
    parameter int unsigned Repeats    = 1,
    parameter int unsigned JobBound   = 400,
    parameter int unsigned AbortBound = 256
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SampleW-1:0] sample_i,
    input logic               abort_req_i
);

  localparam int unsigned SegLen = 32;
  localparam int unsigned Window = SegLen * SegCount * Repeats;
  localparam int unsigned Steps = 8;
  localparam int unsigned StepW = $clog2(Steps + 1);
  localparam int unsigned CountW = 16;

  localparam logic [ApbAddrW-1:0] RegCtrl = 13'h008;
  localparam logic [ApbDataW-1:0] CmdPush = 32'h01;
  localparam logic [ApbDataW-1:0] CmdAbort = 32'h02;
  localparam logic [ApbDataW-1:0] CmdCapture = 32'h08;

  `MRJ_RESET_FIRST

  // The proof holds reset low in the first cycle only, as a reset later on
  // would only restart the same script
`ifdef FORMAL
  `MRJ_ASSUME(ResetOnce, formal_first_q || rst_ni)
`endif

  // Register writes of the job: capture first, then the fields, then the push
  logic [ApbAddrW-1:0] step_addr;
  logic [ApbDataW-1:0] step_data;
  logic [StepW-1:0] step_d, step_q;

  always_comb begin
    unique case (step_q)
      StepW'(0): {step_addr, step_data} = {13'h020, 32'(Window)};
      StepW'(1): {step_addr, step_data} = {RegCtrl, CmdCapture};
      StepW'(2): {step_addr, step_data} = {13'h048, 32'd16};
      StepW'(3):
      {step_addr, step_data} = {13'h078, {6'b0, 2'd0, 1'b0, 7'(SegCount), 3'b0, 13'(SegLen)}};
      StepW'(4): {step_addr, step_data} = {13'h07C, 32'(Repeats)};
      StepW'(5): {step_addr, step_data} = {13'h094, {17'b0, 7'd2, 1'b0, 7'd1}};
      StepW'(6): {step_addr, step_data} = {13'h098, {1'b0, 15'(NumBranches), 1'b0, 15'd0}};
      default: {step_addr, step_data} = {RegCtrl, CmdPush};
    endcase
  end

  // APB master: setup, then access until ready
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_state_e apb_state_d, apb_state_q;
  logic apb_abort_d, apb_abort_q;
  logic abort_done_d, abort_done_q;
  logic                psel;
  logic                penable;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic                irq;
  logic                access_end;
  logic                abort_access;
  logic                job_running;

  assign psel         = apb_state_q != APB_IDLE;
  assign penable      = apb_state_q == APB_ACCESS;
  assign paddr        = apb_abort_q ? RegCtrl : step_addr;
  assign pwdata       = apb_abort_q ? CmdAbort : step_data;
  assign access_end   = penable && pready;
  assign abort_access = access_end && apb_abort_q;

  always_comb begin
    apb_state_d  = apb_state_q;
    apb_abort_d  = apb_abort_q;
    abort_done_d = abort_done_q;
    step_d       = step_q;
    unique case (apb_state_q)
      APB_IDLE: begin
        if (step_q < StepW'(Steps)) begin
          apb_state_d = APB_SETUP;
        end else if (abort_req_i && job_running && !abort_done_q) begin
          apb_state_d  = APB_SETUP;
          apb_abort_d  = 1'b1;
          abort_done_d = 1'b1;
        end
      end
      APB_SETUP: apb_state_d = APB_ACCESS;
      default: begin
        if (pready) begin
          apb_state_d = APB_IDLE;
          apb_abort_d = 1'b0;
          if (!apb_abort_q) begin
            step_d = step_q + StepW'(1);
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q  <= APB_IDLE;
      apb_abort_q  <= 1'b0;
      abort_done_q <= 1'b0;
      step_q       <= '0;
    end else begin
      apb_state_q  <= apb_state_d;
      apb_abort_q  <= apb_abort_d;
      abort_done_q <= abort_done_d;
      step_q       <= step_d;
    end
  end

  // Engine
  mrj_top u_top (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(1'b1),
      .sample_i      (sample_i),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (1'b1),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (4'hF),
      .pprot_i       (3'b0),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  // Job start, abort access and result write
  logic job_start;
  logic result_write;
  logic started_q;
  logic aborted_q;
  logic finished_q;
  logic [CountW-1:0] job_cycles_q;
  logic [CountW-1:0] abort_cycles_q;

  assign job_start    = u_top.u_ctrl.job_start_o;
  assign result_write = u_top.u_ctrl.result_write;
  assign job_running  = started_q && !finished_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      aborted_q      <= 1'b0;
      finished_q     <= 1'b0;
      job_cycles_q   <= '0;
      abort_cycles_q <= '0;
    end else begin
      if (job_start) begin
        started_q <= 1'b1;
      end
      if (abort_access && job_running) begin
        aborted_q <= 1'b1;
      end
      if (result_write) begin
        finished_q <= 1'b1;
      end
      if (job_running && !result_write && job_cycles_q != '1) begin
        job_cycles_q <= job_cycles_q + CountW'(1);
      end
      if (aborted_q && !finished_q && !result_write && abort_cycles_q != '1) begin
        abort_cycles_q <= abort_cycles_q + CountW'(1);
      end
    end
  end

  // Every write is accepted, exactly one job starts and one result follows it
  `MRJ_PROVE(NoRefusal, !rst_ni || !access_end || !pslverr)
  `MRJ_PROVE(OneStart, !rst_ni || !job_start || !started_q)
  `MRJ_PROVE(ResultOfJob, !rst_ni || !result_write || (job_running || job_start))

  // The bounds
  `MRJ_PROVE(JobEnds, !rst_ni || 32'(job_cycles_q) < JobBound)
  `MRJ_PROVE(AbortEnds, !rst_ni || 32'(abort_cycles_q) < AbortBound)

  `MRJ_REACH(JobDone, result_write && !aborted_q)
  `MRJ_REACH(JobAborted, result_write && aborted_q)

  logic unused_outputs;

  assign unused_outputs = ^{prdata, irq};

endmodule
