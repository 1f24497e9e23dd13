// Measurement RAM of the tracking control unit
//
// Corr hands us one measurement entry per visit of a TIC block, and we write
// it whole in that cycle into four 64-bit RAMs, so a visit never waits. APB
// reads take a cycle in which no entry is written. VALID is a flop per
// channel: it is set with the entry and, when the TIC block's visits have
// ended, cleared for every channel that was not measured in that block.

`include "mrj_assert.svh"

module mrj_trk_ctrl_meas
  import mrj_trk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      meas_valid_i,
    input  logic      [ ChannelW-1:0] meas_channel_i,
    input  trk_meas_t                 meas_i,
    input  logic      [TicIndexW-1:0] tic_index_i,
    input  logic                      tic_done_i,
    input  logic                      read_req_i,
    input  logic      [ ChannelW-1:0] read_channel_i,
    input  logic      [          3:0] read_word_i,
    output logic                      read_done_o,
    output logic      [ ApbDataW-1:0] read_data_o
);

  localparam int unsigned NumRams = 4;
  localparam int unsigned RamW = 64;
  localparam int unsigned InfoWord = 0;
  localparam int unsigned ChipWord = 2;
  localparam int unsigned CodeWordIntWord = 8;

  // Entry as stored, eight words with VALID left out
  logic [NumRams-1:0][RamW-1:0] entry;
  logic [ApbDataW-1:0] info;

  always_comb begin
    info = '0;
    info[1] = meas_i.loop_state;
    info[15:8] = tic_index_i;
    info[25:16] = meas_i.cn0;
    info[31] = meas_i.code_word[CodeWordW-1];
  end

  assign entry[0] = {32'(meas_i.epoch), info};
  assign entry[1] = {32'(meas_i.frac), 32'(meas_i.chip)};
  assign entry[2] = {32'(meas_i.carr_phase), 32'(meas_i.carr_cycles)};
  assign entry[3] = {32'(meas_i.code_word[CodeFracW-1:0]), 32'(meas_i.carr_word)};

  // Read requests
  typedef enum logic [1:0] {
    READ_IDLE,
    READ_CAPTURE,
    READ_ANSWER
  } read_state_e;

  read_state_e state_q;
  logic [3:0] word_q;
  logic [ChannelW-1:0] channel_q;
  logic read_issue;
  logic [1:0] read_ram;
  logic [RamW-1:0] data_q;
  logic [NumRams-1:0][RamW-1:0] rdata;

  assign read_issue = state_q == READ_IDLE && read_req_i && !meas_valid_i;
  assign read_ram   = read_word_i == 4'(CodeWordIntWord) ? 2'(InfoWord) : read_word_i[2:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= READ_IDLE;
    end else begin
      unique case (state_q)
        READ_IDLE:    state_q <= read_issue ? READ_CAPTURE : READ_IDLE;
        READ_CAPTURE: state_q <= READ_ANSWER;
        default:      state_q <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      word_q    <= read_word_i;
      channel_q <= read_channel_i;
    end
    if (state_q == READ_CAPTURE) begin
      data_q <= rdata[word_q==4'(CodeWordIntWord)?2'(InfoWord) : word_q[2:1]];
    end
  end

  // RAMs
  for (genvar ram = 0; ram < NumRams; ram++) begin : g_ram
    mrj_ram_sp_mask #(
        .Words(NumChannels),
        .Width(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (meas_valid_i || (read_issue && read_ram == 2'(ram))),
        .we_i   (meas_valid_i),
        .addr_i (meas_valid_i ? meas_channel_i : read_channel_i),
        .wdata_i(entry[ram]),
        .bmask_i('1),
        .rdata_o(rdata[ram])
    );
  end

  // Valid flags
  logic [NumChannels-1:0] valid_q;
  logic [NumChannels-1:0] measured_q;
  logic [NumChannels-1:0] measured_now;

  always_comb begin
    measured_now = '0;
    measured_now[meas_channel_i] = meas_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      measured_q <= '0;
    end else if (tic_done_i) begin
      valid_q    <= (valid_q | measured_now) & (measured_q | measured_now);
      measured_q <= '0;
    end else begin
      valid_q    <= valid_q | measured_now;
      measured_q <= measured_q | measured_now;
    end
  end

  // Answer. Entries that were never written hold whatever the RAM came up
  // with, so reserved bits are masked here.
  logic [ApbDataW-1:0] half;

  assign half = word_q[0] ? data_q[RamW-1:ApbDataW] : data_q[ApbDataW-1:0];

  always_comb begin
    read_data_o = half;
    if (word_q == 4'(CodeWordIntWord)) begin
      read_data_o = 32'(half[31]);
    end else if (word_q == 4'(InfoWord)) begin
      read_data_o = {6'h0, half[25:16], half[15:8], 6'h0, half[1], valid_q[channel_q]};
    end else if (word_q == 4'(ChipWord)) begin
      read_data_o = 32'(half[ChipW-1:0]);
    end
  end

  assign read_done_o = state_q == READ_ANSWER;

  // Assertions
  `MRJ_ASSERT_KNOWN(MeasValidKnown, meas_valid_i)
  `MRJ_ASSERT_KNOWN(TicDoneKnown, tic_done_i)
  `MRJ_ASSERT(MeasKnown, meas_valid_i |-> !$isunknown({meas_channel_i, meas_i}))
  `MRJ_ASSERT(MeasChannelInRange, meas_valid_i |-> 32'(meas_channel_i) < NumChannels)
  `MRJ_ASSERT(ReadWordInRange, read_req_i |-> read_word_i <= 4'(CodeWordIntWord))
  `MRJ_COVER(ReadWaitsForEntry, read_req_i && state_q == READ_IDLE && meas_valid_i)
  `MRJ_COVER(UnmeasuredCleared, tic_done_i && (valid_q & ~measured_q) != '0)

endmodule
