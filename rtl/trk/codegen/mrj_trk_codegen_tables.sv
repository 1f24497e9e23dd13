// Residue tables of the Weil codes, each with the acquisition engine's builder
//
// Each table is an instance of the acquisition engine's residue module, with
// its own 1,024 x 16 RAM and incremental-squares builder, so the two tables
// build at once. Stream reads of the visits and seeks take the table's port
// first, and RESIDUE reads over APB take what is left, two RAM words an APB
// word.

`include "mrj_assert.svh"

module mrj_trk_codegen_tables
  import mrj_trk_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    build_valid_i,
    output logic                                                    build_ready_o,
    input  trk_table_build_t                                        build_i,
    output trk_table_status_t [ResidueTables-1:0]                   status_o,
    input  logic              [ResidueTables-1:0]                   read_req_i,
    input  logic              [ResidueTables-1:0][ResidueAddrW-1:0] read_addr_i,
    output logic              [ResidueTables-1:0]                   read_gnt_o,
    output logic              [ResidueTables-1:0][ResidueWordW-1:0] rdata_o,
    input  logic                                                    code_valid_i,
    output logic                                                    code_ready_o,
    input  trk_code_access_t                                        code_i,
    output logic                                                    code_rvalid_o,
    output logic              [     ApbDataW-1:0]                   code_rdata_o
);

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_CLEAR,
    BUILD_ABORT,
    BUILD_START,
    BUILD_RUN
  } build_state_e;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_LOW,
    READ_HIGH,
    READ_WAIT
  } read_state_e;

  localparam int unsigned HalfW = ApbDataW / 2;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // APB reads, one at a time
  read_state_e read_state_q, read_state_d;
  logic read_table_q;
  logic [ResidueAddrW-2:0] read_word_q;
  logic [ResidueTables-1:0] window_gnt;
  logic read_gnt;
  logic [1:0] low_q;
  logic [1:0] high_q;
  logic [HalfW-1:0] low_data_q;
  logic rvalid_q;

  assign code_ready_o = run_q && read_state_q == READ_IDLE;
  assign read_gnt     = window_gnt[read_table_q];

  always_comb begin
    read_state_d = read_state_q;
    unique case (read_state_q)
      READ_IDLE: begin
        if (code_valid_i && code_ready_o) begin
          read_state_d = READ_LOW;
        end
      end
      READ_LOW: begin
        if (read_gnt) begin
          read_state_d = READ_HIGH;
        end
      end
      READ_HIGH: begin
        if (read_gnt) begin
          read_state_d = READ_WAIT;
        end
      end
      READ_WAIT: begin
        if (rvalid_q) begin
          read_state_d = READ_IDLE;
        end
      end
      default: read_state_d = READ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= READ_IDLE;
      low_q        <= '0;
      high_q       <= '0;
      rvalid_q     <= 1'b0;
    end else begin
      read_state_q <= read_state_d;
      low_q        <= {low_q[0], read_state_q == READ_LOW && read_gnt};
      high_q       <= {high_q[0], read_state_q == READ_HIGH && read_gnt};
      rvalid_q     <= high_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (code_valid_i && code_ready_o) begin
      read_table_q <= code_i.index[ResidueAddrW-1];
      read_word_q  <= code_i.index[ResidueAddrW-2:0];
    end
    if (low_q[1]) begin
      low_data_q <= rdata_o[read_table_q];
    end
    if (high_q[1]) begin
      code_rdata_o <= {rdata_o[read_table_q], low_data_q};
    end
  end

  assign code_rvalid_o = rvalid_q;

  logic unused_access;
  assign unused_access = ^{code_i.write, code_i.space, code_i.index[CodeIndexW-1:ResidueAddrW],
                           code_i.wdata, code_i.strb};

  // Builds and tables
  logic take_build;

  assign take_build = build_valid_i && build_ready_o;

  logic [ResidueTables-1:0] table_busy;

  for (genvar table_index = 0; table_index < ResidueTables; table_index++) begin : g_table
    build_state_e build_state_q, build_state_d;
    logic [ChipW-1:0] prime_q;
    logic start;
    logic abort;
    logic [ChipW-1:0] start_prime;
    logic [ChipW-1:0] table_prime;
    logic table_valid;
    logic building;
    logic window_req;
    logic [ResidueAddrW-1:0] window_addr;
    logic [1:0] stream_gnt;

    // A build starts only for a new prime or an invalid table, and TABLE_BUILD
    // must rebuild in every case. We therefore start a build for prime 0 first
    // and abort it, which leaves the table invalid and the prime unchanged.
    always_comb begin
      build_state_d = build_state_q;
      start         = 1'b0;
      abort         = 1'b0;
      start_prime   = prime_q;
      unique case (build_state_q)
        BUILD_IDLE: begin
          if (take_build && build_i.table_id == 1'(table_index)) begin
            build_state_d = BUILD_CLEAR;
          end
        end
        BUILD_CLEAR: begin
          start         = 1'b1;
          start_prime   = '0;
          build_state_d = BUILD_ABORT;
        end
        BUILD_ABORT: begin
          abort         = 1'b1;
          build_state_d = BUILD_START;
        end
        BUILD_START: begin
          start         = 1'b1;
          build_state_d = BUILD_RUN;
        end
        BUILD_RUN: begin
          if (!building) begin
            build_state_d = BUILD_IDLE;
          end
        end
        default: build_state_d = BUILD_IDLE;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        build_state_q <= BUILD_IDLE;
      end else begin
        build_state_q <= build_state_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_build && build_i.table_id == 1'(table_index)) begin
        prime_q <= build_i.prime;
      end
    end

    assign window_req  = read_table_q == 1'(table_index)
        && read_state_q inside {READ_LOW, READ_HIGH};
    assign window_addr = {read_word_q, read_state_q == READ_HIGH};

    mrj_codegen_residue u_residue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .weil_start_i (start),
        .weil_prime_i (start_prime),
        .abort_i      (abort),
        .stream_req_i ({1'b0, read_req_i[table_index]}),
        .stream_addr_i({ResidueAddrW'(0), read_addr_i[table_index]}),
        .stream_gnt_o (stream_gnt),
        .window_req_i (window_req),
        .window_addr_i(window_addr),
        .window_gnt_o (window_gnt[table_index]),
        .rdata_o      (rdata_o[table_index]),
        .table_prime_o(table_prime),
        .table_valid_o(table_valid),
        .building_o   (building)
    );

    assign read_gnt_o[table_index] = stream_gnt[0];
    // The builder shows its new prime in the cycle it finishes, one cycle
    // before the state returns to idle, so the status counts that cycle as done
    logic finished;

    assign finished = build_state_q == BUILD_RUN && !building;
    assign table_busy[table_index] = build_state_q != BUILD_IDLE;
    assign status_o[table_index] = '{
            building: table_busy[table_index] && !finished,
            valid: table_valid && (!table_busy[table_index] || finished),
            prime: table_prime
        };

    logic unused_gnt;
    assign unused_gnt = stream_gnt[1];

    `MRJ_ASSERT(ReadOfValidTable, read_req_i[table_index] |-> status_o[table_index].valid)
    `MRJ_ASSERT(BuildInRun, building |-> build_state_q != BUILD_IDLE)
    `MRJ_COVER(BuildDone, build_state_q == BUILD_RUN && !building)
  end

  assign build_ready_o = run_q && !table_busy[build_i.table_id];

  // Assertions
  `MRJ_ASSERT_KNOWN(ValidKnown, {build_valid_i, code_valid_i, code_rvalid_o})
  `MRJ_ASSERT_KNOWN(BuildKnown, build_valid_i ? build_i : '0)
  `MRJ_ASSERT(ResidueOnly, code_valid_i |-> code_i.space == CODE_SPACE_RESIDUE && !code_i.write)
  `MRJ_ASSERT(ReadNotBuilding, code_valid_i |-> !status_o[code_i.index[ResidueAddrW-1]].building)
  `MRJ_ASSERT(PrimeOdd, take_build |-> build_i.prime[0] && build_i.prime >= ChipW'(3))
  `MRJ_COVER(BothBuilding, status_o[0].building && status_o[1].building)
  `MRJ_COVER(ReadWaits, read_state_q inside {READ_LOW, READ_HIGH} && !read_gnt)

endmodule
