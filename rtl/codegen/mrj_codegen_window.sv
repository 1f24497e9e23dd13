// Window accesses to the memory code and the residue table. Each 32-bit access is
// split into two 16-bit beats on the selected RAM, lower half first, and one
// response pulse follows the second beat.

`include "mrj_assert.svh"

module mrj_codegen_window
  import mrj_pkg::*;
#(
    localparam int unsigned AddrW = $clog2(ResidueEntries / 16)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 mem_req_valid_i,
    output logic                 mem_req_ready_o,
    input  mem_req_t             mem_req_i,
    output logic                 mem_rsp_valid_o,
    output logic     [     31:0] mem_rsp_rdata_o,
    output logic                 code_req_o,
    output logic                 residue_req_o,
    output logic                 write_o,
    output logic     [AddrW-1:0] addr_o,
    output logic     [     15:0] wdata_o,
    input  logic                 gnt_i,
    input  logic     [     15:0] code_rdata_i,
    input  logic     [     15:0] residue_rdata_i
);

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_ACCESS,
    WINDOW_WAIT
  } state_e;

  typedef struct packed {
    logic valid;
    logic upper;
  } beat_t;

  state_e state_d, state_q;
  mem_req_t req_d, req_q;
  logic upper_d, upper_q;
  beat_t issued_d, issued_q;
  beat_t arrived_q;
  logic [31:0] rdata_d, rdata_q;
  logic rsp_d, rsp_q;
  logic [15:0] beat_rdata;

  assign code_req_o    = (state_q == WINDOW_ACCESS) && (req_q.sel == MEM_CODE);
  assign residue_req_o = (state_q == WINDOW_ACCESS) && (req_q.sel == MEM_RESIDUE);
  assign write_o       = req_q.write;
  assign addr_o        = {req_q.word, upper_q};
  assign wdata_o       = upper_q ? req_q.wdata[31:16] : req_q.wdata[15:0];
  assign beat_rdata    = (req_q.sel == MEM_RESIDUE) ? residue_rdata_i : code_rdata_i;

  always_comb begin
    state_d  = state_q;
    req_d    = req_q;
    upper_d  = upper_q;
    issued_d = '0;
    rdata_d  = rdata_q;
    rsp_d    = 1'b0;
    unique case (state_q)
      WINDOW_IDLE: begin
        if (mem_req_valid_i) begin
          state_d = WINDOW_ACCESS;
          req_d   = mem_req_i;
          upper_d = 1'b0;
        end
      end
      WINDOW_ACCESS: begin
        if (gnt_i) begin
          issued_d = '{valid: 1'b1, upper: upper_q};
          upper_d  = 1'b1;
          if (upper_q) begin
            state_d = WINDOW_WAIT;
          end
        end
      end
      WINDOW_WAIT: begin
        if (rsp_q) begin
          state_d = WINDOW_IDLE;
        end
      end
      default: state_d = WINDOW_IDLE;
    endcase

    // Read data comes two cycles after each grant
    if (arrived_q.valid) begin
      if (arrived_q.upper) begin
        rdata_d[31:16] = beat_rdata;
        rsp_d          = 1'b1;
      end else begin
        rdata_d[15:0] = beat_rdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= WINDOW_IDLE;
      req_q     <= '0;
      upper_q   <= 1'b0;
      issued_q  <= '0;
      arrived_q <= '0;
      rdata_q   <= '0;
      rsp_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      req_q     <= req_d;
      upper_q   <= upper_d;
      issued_q  <= issued_d;
      arrived_q <= issued_q;
      rdata_q   <= rdata_d;
      rsp_q     <= rsp_d;
    end
  end

  assign mem_req_ready_o = state_q == WINDOW_IDLE;
  assign mem_rsp_valid_o = rsp_q;
  assign mem_rsp_rdata_o = rdata_q;

  `MRJ_ASSERT(ReqHeld, mem_req_valid_i && !mem_req_ready_o |=> mem_req_valid_i)
  `MRJ_ASSERT(CodeWordInRange, code_req_o |-> req_q.word < 9'(MemCodeChips / 32))
  `MRJ_ASSERT(NoResidueWrite, residue_req_o |-> !req_q.write)
  `MRJ_ASSERT(GrantOnlyOnRequest, gnt_i |-> code_req_o || residue_req_o)
  `MRJ_ASSERT(OneResponseAWait, rsp_q |-> state_q == WINDOW_WAIT)
  `MRJ_ASSERT_KNOWN(ReqValidKnown, mem_req_valid_i)

endmodule
