// Correlator lane testbench, replays the visits of trk_corr_ref.py and checks states, sums and records

module tb_trk_corr_lanes;
  import mrj_trk_pkg::*;

  localparam int unsigned CodeMax = 2048;
  localparam int unsigned MaxChannels = 16;
  localparam int unsigned FetchDepth = 8;
  localparam int unsigned MaxCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  logic word_valid;
  trk_lane_word_t word;
  trk_lane_visit_t visit;
  trk_lane_update_t update;
  logic hold;
  logic cut;
  logic step_valid;
  logic [ChipStepW-1:0] step;
  trk_chip_window_t window;
  logic state_valid;
  trk_nco_state_t state;
  logic sums_take;
  trk_sums_t sums_in;
  logic sums_valid;
  trk_sums_t sums_out;
  logic record_valid;
  trk_record_t record;

  always #5 clk = ~clk;

  mrj_trk_corr_lanes dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .word_valid_i  (word_valid),
      .word_i        (word),
      .visit_i       (visit),
      .update_i      (update),
      .hold_o        (hold),
      .cut_o         (cut),
      .step_valid_o  (step_valid),
      .step_o        (step),
      .window_i      (window),
      .state_valid_o (state_valid),
      .state_o       (state),
      .sums_take_o   (sums_take),
      .sums_i        (sums_in),
      .sums_valid_o  (sums_valid),
      .sums_o        (sums_out),
      .record_valid_o(record_valid),
      .record_o      (record)
  );

  int unsigned errors = 0;
  int unsigned cycle_count = 0;
  string folder;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  task automatic check(input bit good, input string what);
    if (!good) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
      if (errors > 20) fail("too many mismatches");
    end
  endtask

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MaxCycles) fail("watchdog");
  end

  // Code generator model: the window of the clock whose step leaves this cycle
  logic code_mem[MaxChannels*CodeMax];
  int unsigned window_channel;
  int window_base;
  int window_length = 1;
  int unsigned drive_channel;
  int drive_chip;
  int drive_length;

  function automatic int wrap_chip(int chip, int length);
    int value;
    value = chip % length;
    return value < 0 ? value + length : value;
  endfunction

  always_comb begin
    for (int index = 0; index < WindowChips; index++) begin
      window[index] =
          code_mem[window_channel*CodeMax+wrap_chip(window_base-1+index, window_length)];
    end
  end

  always @(posedge clk) begin
    if (word_valid && word.first) begin
      window_channel <= drive_channel;
      window_base    <= drive_chip;
      window_length  <= drive_length;
    end else if (step_valid) begin
      window_base <= window_base + int'(step);
    end
  end

  // Fetched sums, handed over when the first clock reaches the accumulators
  trk_sums_t fetched[FetchDepth];
  int unsigned fetch_write = 0;
  int unsigned fetch_read = 0;

  assign sums_in = fetched[fetch_read%FetchDepth];

  always @(posedge clk) begin
    if (sums_take) begin
      check(fetch_read != fetch_write, "sums taken with none fetched");
      fetch_read <= fetch_read + 1;
    end
  end

  // Expected results
  int ends_file, records_file;
  int unsigned ends_seen = 0;
  int unsigned records_seen = 0;
  int unsigned cuts_seen = 0;
  int unsigned steps[4] = '{default: 0};
  trk_sums_t expected_sums[FetchDepth];
  int unsigned sums_write = 0;
  int unsigned sums_read = 0;

  task automatic read_sums(input int file, output trk_sums_t sums);
    logic [23:0] value[10];
    int count;
    count = $fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h %h",
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7],
        value[8],
        value[9]
    );
    if (count != 10) fail("cannot read sums");
    for (int tap = 0; tap < NumTaps; tap++) begin
      sums[tap].i = value[2*tap][CorrW-1:0];
      sums[tap].q = value[2*tap+1][CorrW-1:0];
    end
  endtask

  task automatic read_state(input int file, output trk_nco_state_t value);
    logic [31:0] cycles, phase, carr_word, frac, epoch;
    logic [15:0] chip;
    logic [35:0] code_word;
    int count;
    count = $fscanf(file, "%h %h %h %h %h %h %h", cycles, phase, carr_word, chip, frac, code_word,
                    epoch);
    if (count != 7) fail("cannot read a state");
    value = '{
        extra_history: 1'b0,
        carr_cycles: cycles,
        carr_phase: phase,
        carr_word: carr_word,
        code_chip: chip,
        code_frac: frac,
        code_word: code_word[CodeWordW-1:0],
        epoch: epoch
    };
  endtask

  always @(posedge clk) begin
    if (rst_ni && state_valid) begin
      trk_nco_state_t expected;
      trk_sums_t sums;
      int window_end, window_state;
      read_state(ends_file, expected);
      read_sums(ends_file, sums);
      expected.extra_history = state.extra_history;
      window_end = window_base + (step_valid ? int'(step) : 0);
      window_state = int'(signed'(state.code_chip)) - int'(state.extra_history);
      check(wrap_chip(window_end - window_state, window_length) == 0, $sformatf(
            "visit %0d ends with the window at chip %0d, its state at %0d",
            ends_seen,
            window_end,
            window_state
            ));
      check(state == expected, $sformatf(
            "visit %0d state %p, expected %p", ends_seen, state, expected));
      expected_sums[sums_write%FetchDepth] = sums;
      sums_write++;
      ends_seen++;
    end
    if (rst_ni && sums_valid) begin
      check(sums_read != sums_write, "sums without a visit end");
      if (sums_out != expected_sums[sums_read%FetchDepth] && errors < 3) begin
        for (int tap = 0; tap < NumTaps; tap++) begin
          $display("  tap %0d got %0d %0d expected %0d %0d", tap, sums_out[tap].i, sums_out[tap].q,
                   expected_sums[sums_read%FetchDepth][tap].i,
                   expected_sums[sums_read%FetchDepth][tap].q);
        end
      end
      check(
          sums_out == expected_sums[sums_read%FetchDepth], $sformatf(
          "visit %0d sums %p, expected %p", sums_read, sums_out, expected_sums[sums_read%FetchDepth]
          ));
      sums_read++;
    end
    if (rst_ni && record_valid) begin
      logic [7:0] channel;
      logic [1:0] tag;
      logic [31:0] epoch;
      trk_sums_t sums;
      int count;
      count = $fscanf(records_file, "%h %h %h", channel, tag, epoch);
      if (count != 3) fail("record without an expected record");
      read_sums(records_file, sums);
      check(record.channel == ChannelW'(channel) && record.tag == tag && record.epoch == epoch,
            $sformatf(
            "record %0d channel %0d tag %0d epoch %0d, expected %0d %0d %0d",
            records_seen,
            record.channel,
            record.tag,
            record.epoch,
            channel,
            tag,
            epoch
            ));
      check(record.sums == sums, $sformatf(
            "record %0d sums %p, expected %p", records_seen, record.sums, sums));
      records_seen++;
    end
    if (rst_ni && cut) cuts_seen++;
    if (rst_ni && step_valid) steps[step]++;
  end

  // Stimulus
  initial begin
    int visits_file, counts_file, count;
    int unsigned visits, records, cuts, resets, channels;
    int unsigned resets_done = 0;
    trk_nco_state_t dropped_state;
    trk_sums_t dropped_sums;
    logic [7:0] channel, lanes, skip, words, near, far, gap;
    logic history;
    logic visit_cut;
    logic visit_reset;
    logic [1:0] tag, step_code;
    logic [15:0] code_len;
    logic boc, update_valid;
    logic [31:0] update_carr;
    logic [35:0] update_code;
    trk_nco_state_t start;
    trk_sums_t sums;
    logic [NumLanes*SampleW-1:0] samples;

    if (!$value$plusargs("case=%s", folder)) fail("no +case");
    counts_file = $fopen({folder, "/counts.txt"}, "r");
    visits_file = $fopen({folder, "/visits.txt"}, "r");
    ends_file = $fopen({folder, "/ends.txt"}, "r");
    records_file = $fopen({folder, "/records.txt"}, "r");
    if (counts_file == 0 || visits_file == 0 || ends_file == 0 || records_file == 0)
      fail("missing case files");
    count = $fscanf(counts_file, "%h %h %h %h %h", visits, records, cuts, resets, channels);
    if (count != 5 || channels > MaxChannels) fail("cannot read counts.txt");
    $readmemh({folder, "/codes.hex"}, code_mem, 0, channels * CodeMax - 1);

    word_valid = 1'b0;
    word = '0;
    visit = '0;
    update = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned index = 0; index < visits; index++) begin
      count = $fscanf(
          visits_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h",
          channel,
          tag,
          lanes,
          skip,
          words,
          code_len,
          boc,
          near,
          far,
          gap,
          history,
          visit_cut,
          visit_reset
      );
      if (count != 13) fail($sformatf("cannot read visit %0d", index));
      read_state(visits_file, start);
      start.extra_history = history;
      count =
          $fscanf(visits_file, "%h %h %h %h", update_valid, update_carr, update_code, step_code);
      if (count != 4) fail($sformatf("cannot read the update of visit %0d", index));
      read_sums(visits_file, sums);

      word_valid = 1'b0;
      repeat (int'(gap)) @(negedge clk);

      for (int unsigned position = 0; position < words; position++) begin
        count = $fscanf(visits_file, "%h", samples);
        if (count != 1) fail($sformatf("cannot read word %0d of visit %0d", position, index));

        // Reset half way through the visit, and drop its remaining words and its results
        if (visit_reset && position == words / 2) begin
          word_valid = 1'b0;
          word = 'x;
          rst_ni = 1'b0;
          repeat (2) @(negedge clk);
          rst_ni = 1'b1;
          for (int unsigned rest = position + 1; rest < words; rest++) begin
            count = $fscanf(visits_file, "%h", samples);
            if (count != 1) fail($sformatf("cannot read word %0d of visit %0d", rest, index));
          end
          read_state(ends_file, dropped_state);
          read_sums(ends_file, dropped_sums);
          resets_done++;
          break;
        end

        while (hold) begin
          word_valid = 1'b0;
          @(negedge clk);
        end
        word_valid = 1'b1;
        word.first = position == 0;
        word.last = position == int'(words) - 1;
        word.samples = samples;
        if (position == 0) begin
          visit = '{
              channel: ChannelW'(channel),
              tag: tag,
              lanes: LaneCountW'(lanes),
              skip: LaneW'(skip),
              code_len: code_len[ChipW-1:0],
              boc: boc,
              offset_near: OffsetW'(near),
              offset_far: OffsetW'(far),
              state: start
          };
          update = '{
              valid: update_valid,
              carr_word: update_carr,
              code_word: update_code[CodeWordW-1:0],
              step: trk_step_e'(step_code)
          };
          drive_channel = int'(channel);
          drive_chip = int'(signed'(start.code_chip)) - int'(history);
          drive_length = int'(code_len);
          fetched[fetch_write%FetchDepth] = sums;
          fetch_write++;
        end else begin
          visit = 'x;
        end
        @(negedge clk);
      end
      word_valid = 1'b0;
      word = 'x;
      if (visit_reset) continue;
      check(hold == visit_cut, $sformatf("visit %0d flush %0b, expected %0b", index, hold, visit_cut
            ));
    end

    word_valid = 1'b0;
    repeat (20) @(negedge clk);
    check(resets_done == resets, $sformatf("%0d of %0d resets", resets_done, resets));
    check(ends_seen + resets == visits, $sformatf(
          "%0d of %0d visits ended", ends_seen, visits - resets));
    check(sums_read + resets == visits, $sformatf("%0d of %0d sums out", sums_read, visits - resets
          ));
    check(records_seen == records, $sformatf("%0d of %0d records", records_seen, records));
    check(cuts_seen == cuts, $sformatf("%0d cuts, expected %0d", cuts_seen, cuts));
    check(fetch_read == visits, $sformatf("%0d of %0d fetched sums taken", fetch_read, visits));
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display(
        "%0d visits, %0d records, %0d cuts, %0d cycles, window steps of 0 to 3: %0d %0d %0d %0d",
        visits, records_seen, cuts_seen, cycle_count, steps[0], steps[1], steps[2], steps[3]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
