// Residue table of the Weil codes and its builder, in one 1024 x 16 bit-masked RAM.
// A build clears every word and then marks x^2 mod Np for x = 1 .. (Np-1)/2, one
// write a clock, stepping the square by 2x + 1 with one conditional subtraction.
// The two Weil streams share the read port round-robin and the window reads get
// what is left.

`include "mrj_assert.svh"

module mrj_codegen_residue
  import mrj_pkg::*;
#(
    localparam int unsigned Words = ResidueEntries / 16,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        weil_start_i,
    input  logic [ChipW-1:0]            weil_prime_i,
    input  logic                        abort_i,
    input  logic [      1:0]            stream_req_i,
    input  logic [      1:0][AddrW-1:0] stream_addr_i,
    output logic [      1:0]            stream_gnt_o,
    input  logic                        window_req_i,
    input  logic [AddrW-1:0]            window_addr_i,
    output logic                        window_gnt_o,
    output logic [     15:0]            rdata_o,
    output logic [ChipW-1:0]            table_prime_o,
    output logic                        table_valid_o,
    output logic                        building_o
);

  localparam int unsigned WordBits = 16;
  localparam int unsigned OffsetW = $clog2(WordBits);

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_CLEAR,
    BUILD_MARK
  } build_state_e;

  build_state_e state_d, state_q;
  logic [AddrW-1:0] clear_addr_d, clear_addr_q;
  logic [ChipW-1:0] prime_d, prime_q;
  logic [ChipW-1:0] square_d, square_q;
  logic [ChipW:0] step_d, step_q;
  logic [ChipW-1:0] marks_left_d, marks_left_q;
  logic [ChipW-1:0] table_prime_d, table_prime_q;
  logic table_valid_d, table_valid_q;
  logic last_stream_d, last_stream_q;
  logic read_pending_q;
  logic [15:0] rdata_q;

  logic need_build;
  logic [ChipW:0] square_sum;
  logic [ChipW+1:0] square_wrapped;

  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [WordBits-1:0] ram_wdata;
  logic [WordBits-1:0] ram_mask;
  logic [WordBits-1:0] ram_rdata;

  assign need_build     = weil_start_i && (!table_valid_q || (table_prime_q != weil_prime_i));

  // Next square k + 2x + 1, less Np once it reaches Np
  assign square_sum     = {1'b0, square_q} + step_q;
  assign square_wrapped = {1'b0, square_sum} - {2'b00, prime_q};

  // Builder
  always_comb begin
    state_d       = state_q;
    clear_addr_d  = clear_addr_q;
    prime_d       = prime_q;
    square_d      = square_q;
    step_d        = step_q;
    marks_left_d  = marks_left_q;
    table_prime_d = table_prime_q;
    table_valid_d = table_valid_q;
    unique case (state_q)
      BUILD_IDLE: begin
        if (need_build) begin
          state_d       = BUILD_CLEAR;
          clear_addr_d  = '0;
          prime_d       = weil_prime_i;
          table_valid_d = 1'b0;
        end
      end
      BUILD_CLEAR: begin
        clear_addr_d = clear_addr_q + 1'b1;
        if (clear_addr_q == AddrW'(Words - 1)) begin
          state_d      = BUILD_MARK;
          square_d     = ChipW'(1);
          step_d       = (ChipW + 1)'(3);
          marks_left_d = prime_q >> 1;
          if ((prime_q >> 1) == '0) begin
            state_d       = BUILD_IDLE;
            table_prime_d = prime_q;
            table_valid_d = 1'b1;
          end
        end
      end
      BUILD_MARK: begin
        square_d     = square_wrapped[ChipW+1] ? square_sum[ChipW-1:0] : square_wrapped[ChipW-1:0];
        step_d       = step_q + (ChipW + 1)'(2);
        marks_left_d = marks_left_q - 1'b1;
        if (marks_left_q == ChipW'(1)) begin
          state_d       = BUILD_IDLE;
          table_prime_d = prime_q;
          table_valid_d = 1'b1;
        end
      end
      default: state_d = BUILD_IDLE;
    endcase
    if (abort_i) begin
      state_d = BUILD_IDLE;
      if (state_q != BUILD_IDLE) begin
        table_valid_d = 1'b0;
      end
    end
  end

  // Builder, then the streams in turn, then the window
  always_comb begin
    stream_gnt_o  = '0;
    window_gnt_o  = 1'b0;
    last_stream_d = last_stream_q;
    ram_req       = 1'b0;
    ram_we        = 1'b0;
    ram_addr      = window_addr_i;
    ram_wdata     = '1;
    ram_mask      = '1;
    if (state_q == BUILD_CLEAR) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = clear_addr_q;
      ram_wdata = '0;
    end else if (state_q == BUILD_MARK) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = square_q[OffsetW+:AddrW];
      ram_mask = WordBits'(1) << square_q[OffsetW-1:0];
    end else if (stream_req_i != '0) begin
      ram_req = 1'b1;
      if (stream_req_i[1] && (!stream_req_i[0] || !last_stream_q)) begin
        stream_gnt_o[1] = 1'b1;
        ram_addr        = stream_addr_i[1];
        last_stream_d   = 1'b1;
      end else begin
        stream_gnt_o[0] = 1'b1;
        ram_addr        = stream_addr_i[0];
        last_stream_d   = 1'b0;
      end
    end else if (window_req_i) begin
      ram_req      = 1'b1;
      window_gnt_o = 1'b1;
    end
  end

  mrj_ram_sp_mask #(
      .Words(Words),
      .Width(WordBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .bmask_i(ram_mask),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= BUILD_IDLE;
      clear_addr_q   <= '0;
      prime_q        <= '0;
      square_q       <= '0;
      step_q         <= '0;
      marks_left_q   <= '0;
      table_prime_q  <= '0;
      table_valid_q  <= 1'b0;
      last_stream_q  <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      clear_addr_q   <= clear_addr_d;
      prime_q        <= prime_d;
      square_q       <= square_d;
      step_q         <= step_d;
      marks_left_q   <= marks_left_d;
      table_prime_q  <= table_prime_d;
      table_valid_q  <= table_valid_d;
      last_stream_q  <= last_stream_d;
      read_pending_q <= ram_req && !ram_we;
    end
  end

  // Macro output straight into a register
  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      rdata_q <= ram_rdata;
    end
  end

  assign rdata_o       = rdata_q;
  assign table_prime_o = table_prime_q;
  assign table_valid_o = table_valid_q;
  assign building_o    = state_q != BUILD_IDLE;

  `MRJ_ASSERT(SquareBelowPrime, state_q == BUILD_MARK |-> square_q < prime_q)
  `MRJ_ASSERT(OneGrant, $onehot0({stream_gnt_o, window_gnt_o}))
  `MRJ_ASSERT(NoReadWhileBuilding, building_o |-> stream_gnt_o == '0 && !window_gnt_o)
  `MRJ_ASSERT(InvalidWhileBuilding, building_o |-> !table_valid_q)
  `MRJ_ASSERT_KNOWN(StateKnown, state_q)

  `MRJ_COVER(BuildDone, state_q == BUILD_MARK && state_d == BUILD_IDLE)

endmodule
