// LFSR seek testbench, replays the requests of trk_codegen_seek.py

module tb_trk_codegen_seek;
  import mrj_trk_pkg::*;

  localparam int unsigned SeekSlack = 64;
  localparam int unsigned LongHold = 16;
  localparam int unsigned MinLongHolds = 4;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned BackpressureCycles = 32;
  localparam int unsigned ReadyOdds[4] = '{8, 6, 4, 1};

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic req_valid;
  logic req_ready;
  trk_seek_req_t req;
  logic abort;
  logic result_valid;
  logic result_ready;
  trk_seek_result_t result;

  mrj_trk_codegen_seek u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .abort_i       (abort),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result)
  );

  // Case
  trk_seek_req_t requests[];
  int unsigned gaps[];
  int unsigned abort_after[];
  trk_seek_result_t expected[];
  int unsigned cycle_limit = 1_000_000;
  string folder;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned owed = 0;
  int unsigned taken = 0;
  int unsigned aborts = 0;
  int unsigned long_holds = 0;
  int unsigned longest_hold = 0;
  int unsigned longest_seek = 0;

  task automatic fail(input string reason);
    errors++;
    $error("%s", reason);
    if (errors >= 10) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  function automatic int open_case(input string name);
    int file;
    file = $fopen({folder, "/", name}, "r");
    if (file == 0) begin
      $display("TEST FAILED: no %s in %s", name, folder);
      $finish;
    end
    return file;
  endfunction

  task automatic read_case();
    int file;
    int fields;
    int unsigned count;
    int unsigned
        channel, tag, code_len, a_taps, a_init, a_out, a_short, b_taps, b_init, b_out, b_short;
    int unsigned start_chip, gap, abort_cycle;
    int unsigned window, index, a_state, a_count, b_state, b_count;

    file   = open_case("requests.txt");
    fields = $fscanf(file, "%h %h", count, cycle_limit);
    if (fields != 2) begin
      $display("TEST FAILED: requests.txt header unparsed");
      $finish;
    end
    requests = new[count];
    gaps = new[count];
    abort_after = new[count];
    for (int unsigned number = 0; number < count; number++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          channel,
          tag,
          code_len,
          a_taps,
          a_init,
          a_out,
          a_short,
          b_taps,
          b_init,
          b_out,
          b_short,
          start_chip,
          gap,
          abort_cycle
      );
      if (fields != 14) begin
        $display("TEST FAILED: requests.txt line %0d unparsed", number + 2);
        $finish;
      end
      requests[number] = '{
          channel: ChannelW'(channel),
          tag: RunTagW'(tag),
          code: '{
              code_len: ChipW'(code_len),
              a: '{
                  taps: ChipW'(a_taps),
                  init: ChipW'(a_init),
                  out_mask: ChipW'(a_out),
                  short_len: ChipW'(a_short)
              },
              b: '{
                  taps: ChipW'(b_taps),
                  init: ChipW'(b_init),
                  out_mask: ChipW'(b_out),
                  short_len: ChipW'(b_short)
              }
          },
          start_chip: ChipW'(start_chip)
      };
      gaps[number] = gap;
      abort_after[number] = abort_cycle;
    end
    $fclose(file);

    file   = open_case("results.txt");
    fields = $fscanf(file, "%h", count);
    if (fields != 1) begin
      $display("TEST FAILED: results.txt header unparsed");
      $finish;
    end
    expected = new[count];
    for (int unsigned number = 0; number < count; number++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h",
          channel,
          tag,
          window,
          index,
          a_state,
          a_count,
          b_state,
          b_count
      );
      if (fields != 8) begin
        $display("TEST FAILED: results.txt line %0d unparsed", number + 2);
        $finish;
      end
      expected[number] = '{
          channel: ChannelW'(channel),
          tag: RunTagW'(tag),
          state: '{
              regs: '{
                  a_state: ChipW'(a_state),
                  a_count: ChipW'(a_count),
                  b_state: ChipW'(b_state),
                  b_count: ChipW'(b_count),
                  index: ChipW'(index)
              },
              window: trk_chip_window_t'(window)
          }
      };
    end
    $fclose(file);
  endtask

  // Cycle count and watchdog
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $error("watchdog after %0d cycles", cycle);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // Pseudo-random streams, one per process so that both simulators draw alike
  int unsigned data_noise;
  int unsigned ready_noise;

  function automatic trk_seek_req_t noise_request();
    logic [$bits(trk_seek_req_t)-1:0] bits;
    for (int index = 0; index < $bits(trk_seek_req_t); index++) begin
      if (index % 16 == 0) data_noise = data_noise * 1103515245 + 12345;
      bits[index] = data_noise[16+index%16];
    end
    return bits;
  endfunction

  // Abort, a one-cycle pulse after the edge of cycle abort_at
  int unsigned abort_at = 0;

  always @(posedge clk) begin
    abort <= rst_ni && cycle == abort_at;
  end

  // Result backpressure, its odds drawn again every 32 cycles
  int unsigned ready_odds = 8;

  always @(posedge clk) begin
    ready_noise = ready_noise * 1103515245 + 12345;
    if (cycle % BackpressureCycles == 0) begin
      ready_odds = ReadyOdds[ready_noise[25:24]];
    end
    result_ready <= rst_ni && (ready_noise >> 20) % 8 < ready_odds;
  end

  // Result check, in the order the requests were taken
  always @(posedge clk) begin
    if (rst_ni && result_valid && result_ready) begin
      checks++;
      if (taken >= owed) begin
        fail($sformatf(
             "result for channel %0d tag %0d with no seek owed", result.channel, result.tag));
      end else if (result !== expected[taken]) begin
        fail($sformatf(
             "result %0d: channel %0d tag %0d window %b index %0d A %h/%0d B %h/%0d, expected channel %0d tag %0d window %b index %0d A %h/%0d B %h/%0d",
             taken,
             result.channel,
             result.tag,
             result.state.window,
             result.state.regs.index,
             result.state.regs.a_state,
             result.state.regs.a_count,
             result.state.regs.b_state,
             result.state.regs.b_count,
             expected[taken].channel,
             expected[taken].tag,
             expected[taken].state.window,
             expected[taken].state.regs.index,
             expected[taken].state.regs.a_state,
             expected[taken].state.regs.a_count,
             expected[taken].state.regs.b_state,
             expected[taken].state.regs.b_count
             ));
      end
      taken++;
    end
  end

  // Seek time limit, C + 64 cycles from the handshake to the result
  bit due = 1'b0;
  int unsigned due_at;
  int unsigned taken_at;

  task automatic tick();
    @(posedge clk);
    if (due && result_valid) begin
      due = 1'b0;
      if (cycle - taken_at > longest_seek) longest_seek = cycle - taken_at;
    end else if (due && cycle > due_at) begin
      due = 1'b0;
      fail($sformatf("seek taken at cycle %0d has no result by cycle %0d", taken_at, due_at));
    end
  endtask

  // Requests, each raised after its gap and held until taken
  task automatic send_requests();
    for (int unsigned number = 0; number < requests.size(); number++) begin
      int unsigned held;

      if (gaps[number] != 0) begin
        req_valid <= 1'b0;
        repeat (gaps[number]) begin
          req <= noise_request();
          tick();
        end
      end

      req_valid <= 1'b1;
      req <= requests[number];
      held = 0;
      tick();
      while (!req_ready) begin
        held++;
        tick();
      end
      if (held >= LongHold) long_holds++;
      if (held > longest_hold) longest_hold = held;

      if (abort_after[number] != 0) begin
        abort_at <= cycle + abort_after[number];
        aborts++;
      end else begin
        owed++;
        due = 1'b1;
        taken_at = cycle;
        due_at = cycle + int'(requests[number].code.code_len) + SeekSlack;
      end
    end
    req_valid <= 1'b0;
    req <= noise_request();
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("case=%s", folder)) begin
      $display("TEST FAILED: no +case");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    data_noise = seed;
    ready_noise = ~seed;
    req_valid = 1'b0;
    req = '0;
    abort = 1'b0;
    result_ready = 1'b0;

    read_case();
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);

    send_requests();
    while (taken < expected.size() || due) tick();
    repeat (DrainCycles) tick();

    checks++;
    if (result_valid) begin
      fail("result left over after the last seek");
    end
    if (taken != expected.size() || owed != expected.size()) begin
      fail($sformatf(
           "%0d results taken and %0d seeks owed, expected %0d", taken, owed, expected.size()));
    end
    if (long_holds < MinLongHolds || aborts == 0) begin
      fail($sformatf(
           "only %0d requests held %0d cycles or more and %0d aborts", long_holds, LongHold, aborts
           ));
    end

    $display(
        "%0d seeks, %0d aborted, %0d held %0d cycles or more, longest hold %0d, longest seek %0d",
        requests.size(), aborts, long_holds, LongHold, longest_hold, longest_seek);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
