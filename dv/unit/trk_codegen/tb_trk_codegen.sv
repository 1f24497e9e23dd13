// LFSR code generator testbench, replays the seeks and visits of trk_codegen_vectors.py

`include "mrj_assert.svh"

module tb_trk_codegen;
  import mrj_trk_pkg::*;

  localparam int unsigned MaxChannels = 8;
  localparam int unsigned SeekSlack = 64;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // Seek
  logic seek_valid;
  logic seek_ready;
  trk_seek_req_t seek_req;
  logic seek_abort;
  logic result_valid;
  logic result_ready;
  trk_seek_result_t result;

  mrj_trk_codegen_seek u_seek (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .req_valid_i   (seek_valid),
      .req_ready_o   (seek_ready),
      .req_i         (seek_req),
      .abort_i       (seek_abort),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result)
  );

  // Visits
  logic load;
  trk_lfsr_state_t load_state;
  trk_lfsr_code_t load_code;
  logic start;
  logic step_valid;
  logic [ChipStepW-1:0] step;
  logic visit_end;
  trk_chip_window_t window;
  logic state_valid;
  trk_lfsr_state_t state;

  mrj_trk_codegen_advance u_advance (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .load_i       (load),
      .load_state_i (load_state),
      .load_code_i  (load_code),
      .start_i      (start),
      .step_valid_i (step_valid),
      .step_i       (step),
      .end_i        (visit_end),
      .window_o     (window),
      .state_valid_o(state_valid),
      .state_o      (state)
  );

  // Channel table and the code state RAM that the testbench keeps
  trk_lfsr_code_t codes[MaxChannels];
  trk_lfsr_state_t ram[MaxChannels];
  logic [ChipW-1:0] starts[MaxChannels];
  trk_chip_window_t seek_windows[MaxChannels];
  logic [ChipW-1:0] seek_indices[MaxChannels];
  int unsigned aborts[MaxChannels];

  int unsigned errors = 0;
  int unsigned checks = 0;
  string folder;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR: %s", reason);
    if (errors >= 10) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  task automatic read_channels(output int unsigned count);
    int file;
    int fields;
    int unsigned number, code_len, a_taps, a_init, a_out, a_short, b_taps, b_init, b_out, b_short;
    int unsigned start_chip, seek_window, seek_index, abort_after;

    file = $fopen({folder, "/channels.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED: no channels.txt in %s", folder);
      $finish;
    end
    fields = $fscanf(file, "%h", count);
    for (int unsigned index = 0; index < count; index++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          number,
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
          seek_window,
          seek_index,
          abort_after
      );
      if (fields != 14) begin
        $display("TEST FAILED: channels.txt line %0d unparsed", index + 2);
        $finish;
      end
      codes[number] = '{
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
      };
      starts[number] = ChipW'(start_chip);
      seek_windows[number] = trk_chip_window_t'(seek_window);
      seek_indices[number] = ChipW'(seek_index);
      aborts[number] = abort_after;
    end
    $fclose(file);
  endtask

  // One seek, optionally preceded by a seek to another chip that is aborted
  task automatic run_seek(input int unsigned channel);
    int unsigned cycles;
    int unsigned limit;

    if (aborts[channel] != 0) begin
      seek_req <= '{
          channel: ChannelW'(channel),
          tag: '0,
          code: codes[channel],
          start_chip: ChipW'((int'(starts[channel]) + 1) % int'(codes[channel].code_len))
      };
      seek_valid <= 1'b1;
      do @(posedge clk); while (!seek_ready);
      seek_valid <= 1'b0;
      repeat (aborts[channel]) @(posedge clk);
      seek_abort <= 1'b1;
      @(posedge clk);
      seek_abort <= 1'b0;
    end

    seek_req <= '{
        channel: ChannelW'(channel),
        tag: 2'd1,
        code: codes[channel],
        start_chip: starts[channel]
    };
    seek_valid <= 1'b1;
    do @(posedge clk); while (!seek_ready);
    seek_valid <= 1'b0;
    cycles = 0;
    limit  = int'(codes[channel].code_len) + SeekSlack;
    result_ready <= 1'b1;
    while (!result_valid) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        fail($sformatf("channel %0d: seek takes over %0d cycles", channel, limit));
        return;
      end
    end
    result_ready <= 1'b0;
    checks++;
    if (result.channel != ChannelW'(channel) || result.tag != 2'd1) begin
      fail($sformatf(
           "channel %0d: seek result for channel %0d tag %0d", channel, result.channel, result.tag
           ));
    end
    if (result.state.window != seek_windows[channel] || result.state.regs.index != seek_indices[channel]) begin
      fail($sformatf(
           "channel %0d: seek to chip %0d gave window %b index %0d, expected %b index %0d",
           channel,
           starts[channel],
           result.state.window,
           result.state.regs.index,
           seek_windows[channel],
           seek_indices[channel]
           ));
    end
    ram[channel] = result.state;
    $display("seek of channel %0d to chip %0d of %0d: %0d cycles", channel, starts[channel],
             codes[channel].code_len, cycles);
    @(posedge clk);
  endtask

  // Visit replay, one line a cycle
  task automatic run_visits();
    int file;
    int fields;
    int unsigned count;
    int unsigned line_start, line_load, load_ch, line_step_valid, line_step, line_end, end_ch;
    int unsigned wb_window, wb_index, check, expected;
    int unsigned pending_ch;
    logic pending_wb;
    trk_chip_window_t pending_window;
    logic [ChipW-1:0] pending_index;

    file = $fopen({folder, "/cycles.txt"}, "r");
    fields = $fscanf(file, "%h", count);
    pending_wb = 1'b0;
    pending_ch = 0;
    pending_window = '0;
    pending_index = '0;
    for (int unsigned cycle = 0; cycle < count; cycle++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h",
          line_start,
          line_load,
          load_ch,
          line_step_valid,
          line_step,
          line_end,
          end_ch,
          wb_window,
          wb_index,
          check,
          expected
      );
      if (fields != 11) begin
        fail($sformatf("cycles.txt line %0d unparsed", cycle + 2));
        break;
      end
      start      <= line_start[0];
      load       <= line_load[0];
      load_state <= ram[load_ch];
      load_code  <= codes[load_ch];
      step_valid <= line_step_valid[0];
      step       <= ChipStepW'(line_step);
      visit_end  <= line_end[0];
      @(negedge clk);
      if (check != 0) begin
        checks++;
        if (window !== trk_chip_window_t'(expected)) begin
          fail($sformatf(
               "cycle %0d: window %b, expected %b", cycle, window, trk_chip_window_t'(expected)));
        end
      end
      @(posedge clk);
      if (pending_wb) begin
        checks++;
        if (!state_valid) begin
          fail($sformatf("cycle %0d: no write-back of channel %0d", cycle, pending_ch));
        end else if (state.window != pending_window || state.regs.index != pending_index) begin
          fail($sformatf(
               "cycle %0d: channel %0d written back with window %b index %0d, expected %b index %0d",
               cycle,
               pending_ch,
               state.window,
               state.regs.index,
               pending_window,
               pending_index
               ));
        end
        ram[pending_ch] = state;
      end else if (state_valid) begin
        fail($sformatf("cycle %0d: write-back without a visit end", cycle));
      end
      pending_wb = line_end[0];
      pending_ch = end_ch;
      pending_window = trk_chip_window_t'(wb_window);
      pending_index = ChipW'(wb_index);
    end
    $fclose(file);
  endtask

  initial begin
    int unsigned channels;

    if (!$value$plusargs("case=%s", folder)) begin
      $display("TEST FAILED: no +case");
      $finish;
    end
    seek_valid = 1'b0;
    seek_req = '0;
    seek_abort = 1'b0;
    result_ready = 1'b0;
    load = 1'b0;
    load_state = '0;
    load_code = '0;
    start = 1'b0;
    step_valid = 1'b0;
    step = '0;
    visit_end = 1'b0;

    read_channels(channels);
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);

    for (int unsigned channel = 0; channel < channels; channel++) begin
      run_seek(channel);
    end
    run_visits();

    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
