// Reader harness: free bank data and FFT ready, jobs and starts at any time

`include "mrj_formal.svh"

module mrj_formal_be_reader
  import mrj_pkg::*;
#(
    localparam int unsigned BankWordW  = 4 * CohW,
    localparam int unsigned BankWordAW = BankAddrW - 1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     clear_i,
    input logic      [SegCountW-1:0]                seg_count_i,
    input fft_size_e                                fft_size_i,
    input logic                                     start_i,
    input logic                                     slot_i,
    input logic      [ NumBanks-1:0][BankWordW-1:0] rd_data_i,
    input logic                                     fft_ready_i
);

  `MRJ_RESET_FIRST



  logic                     fetch_busy;
  logic                     rd_en;
  logic    [BankWordAW-1:0] rd_word;
  logic                     fft_valid;
  fft_in_t                  fft_data;
  logic                     release_slot;
  logic                     idle;

  mrj_corr_reader u_reader (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .seg_count_i (seg_count_i),
      .fft_size_i  (fft_size_i),
      .start_i     (start_i),
      .slot_i      (slot_i),
      .fetch_busy_o(fetch_busy),
      .rd_en_o     (rd_en),
      .rd_word_o   (rd_word),
      .rd_data_i   (rd_data_i),
      .fft_valid_o (fft_valid),
      .fft_ready_i (fft_ready_i),
      .fft_o       (fft_data),
      .release_o   (release_slot),
      .idle_o      (idle)
  );

  mrj_be_reader_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .seg_count_i (seg_count_i),
      .fft_size_i  (fft_size_i),
      .start_i     (start_i),
      .fetch_busy_o(fetch_busy),
      .rd_en_o     (rd_en),
      .fft_valid_o (fft_valid),
      .fft_ready_i (fft_ready_i),
      .fft_o       (fft_data),
      .release_o   (release_slot),
      .idle_o      (idle)
  );

`ifdef MRJ_BE_HELP
  // Helper invariants for the induction. Stream words issued and not yet used
  // sit in the in-flight, landing and stream-buffer registers, and the check's
  // pass position trails the reader's by the point in its output register.
  localparam int unsigned FlatW = BranchW + FftPosW + 2;
  localparam int unsigned WordCountW = BranchW + 2;

  logic [     FftPosW:0] points;
  logic [     FlatW-1:0] check_flat;
  logic [     FlatW-1:0] reader_flat;
  logic [     FlatW-1:0] pass_points;
  logic                  out_end;
  logic [WordCountW-1:0] held_words;
  logic [WordCountW-1:0] used_words;
  logic [WordCountW-1:0] issued_words;
  logic [WordCountW-1:0] expected_words;
  logic [WordCountW-1:0] fetch_reads;

  assign points = (FftPosW + 1)'(fft_points(fft_size_i));
  assign pass_points = FlatW'(NumBranches) * FlatW'(points);
  assign check_flat = FlatW'(u_check.branch_q) * FlatW'(points) + FlatW'(u_check.point_q);
  assign reader_flat = FlatW'(u_reader.branch_q) * FlatW'(points) + FlatW'(u_reader.point_q);
  assign out_end = u_reader.out_valid_q && u_reader.out_q.last && u_reader.out_q.pass_last;

  assign held_words = WordCountW'(u_reader.inflight_q && u_reader.inflight_stream_q) +
                      WordCountW'(u_reader.land_valid_q && u_reader.land_stream_q) +
                      WordCountW'(u_reader.sb_valid_q);
  assign used_words = WordCountW'(u_reader.branch_q) +
                      WordCountW'(SegCountW'(u_reader.point_q) >= seg_count_i);
  assign issued_words = WordCountW'(u_reader.fetch_branch_q);
  assign fetch_reads = 2 * WordCountW'(u_reader.fetch_branch_q) +
                       WordCountW'(u_reader.fetch_stream_q);

  always_comb begin
    expected_words = '0;
    unique case (u_reader.streams_q)
      2'd1: begin
        expected_words = u_reader.fetch_q ? issued_words - used_words :
            WordCountW'(NumBranches) - used_words;
      end
      2'd2: begin
        expected_words = WordCountW'(NumBranches) - used_words + issued_words;
      end
      default: expected_words = '0;
    endcase
  end

  `MRJ_PROVE(HelperPending, !rst_ni || u_check.pending_q == u_reader.streams_q + 2'(out_end))
  `MRJ_PROVE(HelperStreams, !rst_ni || u_reader.streams_q != 2'd3)
  `MRJ_PROVE(HelperFetchStream, !rst_ni || !u_reader.fetch_q || u_reader.streams_q != '0)
  `MRJ_PROVE(HelperSecondFetch, !rst_ni || u_reader.streams_q != 2'd2 || u_reader.fetch_q)
  `MRJ_PROVE(HelperWords, !rst_ni || held_words == expected_words)
  `MRJ_PROVE(
      HelperWordsIssued,
      !rst_ni || u_reader.streams_q != 2'd1 || !u_reader.fetch_q || issued_words >= used_words)
  `MRJ_PROVE(
      HelperOneWord,
      !rst_ni || (u_reader.fetch_word_q == '0 && u_reader.inflight_word_q == '0 && u_reader.land_word_q == '0))
  `MRJ_PROVE(
      HelperIdle,
      !rst_ni || u_reader.streams_q != '0 || (!u_reader.inflight_q && !u_reader.land_valid_q && !u_reader.sb_valid_q && u_reader.point_q == '0 && u_reader.branch_q == '0))
  `MRJ_PROVE(
      HelperLanding,
      !rst_ni || !u_reader.inflight_q || !u_reader.land_valid_q || !u_reader.land_stream_q || u_reader.sb_valid_q == 1'b0)
  `MRJ_PROVE(
      HelperReads,
      !rst_ni || (u_reader.fetch_q ? WordCountW'(u_check.reads_q) == fetch_reads : (u_check.reads_q == '0 || 32'(u_check.reads_q) == 2 * NumBranches)))
  `MRJ_PROVE(HelperPoint, !rst_ni || (FftPosW + 1)'(u_reader.point_q) < points)
  `MRJ_PROVE(HelperCheckPoint, !rst_ni || (FftPosW + 1)'(u_check.point_q) < points)
  `MRJ_PROVE(
      HelperTrail,
      !rst_ni || reader_flat == ((check_flat + FlatW'(fft_valid) == pass_points) ? '0 : check_flat + FlatW'(fft_valid)))
  `MRJ_PROVE(HelperOutEnd, !rst_ni || u_reader.streams_q != '0 || !fft_valid || out_end)
`endif

  // A frame taken whole after a refused point
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (fft_valid && !fft_ready_i) begin
      refused_q <= 1'b1;
    end
  end

  `MRJ_REACH(FrameAfterRefusal, rst_ni && refused_q && fft_valid && fft_ready_i && fft_data.last)

  logic unused_outputs;

  assign unused_outputs = ^{rd_word, formal_first_q};

endmodule
