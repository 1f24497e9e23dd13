// Code generator testbench for Weil and memory codes, replays trk_codegen_streams.py

`include "mrj_assert.svh"

module tb_trk_codegen_streams;
  import mrj_trk_pkg::*;

  localparam int unsigned MaxChannels = 8;
  localparam int unsigned ResidueWords = 512;
  localparam int unsigned MemWords = 128;
  localparam int unsigned SeekLimit = 64;
  localparam int unsigned BuildSlack = 32;
  localparam int unsigned BuildClear = 1024;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic [NumChannels-1:0][RunTagW-1:0] tags;
  trk_chan_state_e [NumChannels-1:0] states;
  logic chan_start_valid;
  logic chan_start_ready;
  trk_chan_start_t chan_start;
  logic seek_done_valid;
  trk_seek_done_t seek_done;
  logic seek_busy;
  logic visit_valid;
  logic visit_ready;
  trk_visit_t visit;
  trk_state_access_t access;
  logic start;
  logic step_valid;
  logic [ChipStepW-1:0] step;
  logic visit_end;
  trk_chip_window_t window;
  logic code_valid;
  logic code_ready;
  trk_code_access_t code;
  logic code_rvalid;
  logic [ApbDataW-1:0] code_rdata;
  logic build_valid;
  logic build_ready;
  trk_table_build_t build;
  trk_table_status_t [ResidueTables-1:0] table_status;

  mrj_trk_codegen u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .tags_i             (tags),
      .state_i            (states),
      .chan_start_valid_i (chan_start_valid),
      .chan_start_ready_o (chan_start_ready),
      .chan_start_i       (chan_start),
      .seek_done_valid_o  (seek_done_valid),
      .seek_done_o        (seek_done),
      .seek_busy_o        (seek_busy),
      .visit_valid_i      (visit_valid),
      .visit_ready_o      (visit_ready),
      .visit_i            (visit),
      .access_i           (access),
      .start_i            (start),
      .step_valid_i       (step_valid),
      .step_i             (step),
      .end_i              (visit_end),
      .window_o           (window),
      .code_valid_i       (code_valid),
      .code_ready_o       (code_ready),
      .code_i             (code),
      .code_rvalid_o      (code_rvalid),
      .code_rdata_o       (code_rdata),
      .table_build_valid_i(build_valid),
      .table_build_ready_o(build_ready),
      .table_build_i      (build),
      .table_status_o     (table_status)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  string folder;
  int unsigned primes[ResidueTables];
  logic [ApbDataW-1:0] residue[ResidueTables][ResidueWords];
  logic [ApbDataW-1:0] memory[int unsigned];
  trk_chan_cfg_t cfgs[MaxChannels];
  trk_chip_window_t seek_windows[MaxChannels];
  int unsigned channels;
  int unsigned longest_seek = 0;
  int unsigned longest_wait = 0;
  bit visits_done = 1'b0;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR: %s", reason);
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
    int unsigned count, address, value;
    int unsigned source, code_len, weil_mode, table_id, slot, index, pos, start_chip;
    int unsigned a_taps, a_init, a_out, a_short, b_taps, b_init, b_out, b_short, seek_window;

    file   = open_case("tables.txt");
    fields = $fscanf(file, "%h %h", primes[0], primes[1]);
    for (int t = 0; t < ResidueTables; t++) begin
      for (int i = 0; i < ResidueWords; i++) begin
        fields = $fscanf(file, "%h", value);
        if (fields != 1) begin
          $display("TEST FAILED: tables.txt unparsed");
          $finish;
        end
        residue[t][i] = value;
      end
    end
    $fclose(file);

    file   = open_case("memory.txt");
    fields = $fscanf(file, "%h", count);
    for (int unsigned line = 0; line < count; line++) begin
      fields = $fscanf(file, "%h %h", address, value);
      if (fields != 2) begin
        $display("TEST FAILED: memory.txt line %0d unparsed", line + 2);
        $finish;
      end
      memory[address] = value;
    end
    $fclose(file);

    file   = open_case("channels.txt");
    fields = $fscanf(file, "%h", channels);
    for (int unsigned number = 0; number < channels; number++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          source,
          code_len,
          weil_mode,
          table_id,
          slot,
          index,
          pos,
          start_chip,
          a_taps,
          a_init,
          a_out,
          a_short,
          b_taps,
          b_init,
          b_out,
          b_short,
          seek_window
      );
      if (fields != 17) begin
        $display("TEST FAILED: channels.txt line %0d unparsed", number + 2);
        $finish;
      end
      cfgs[number] = '0;
      cfgs[number].code_src = trk_code_src_e'(source);
      cfgs[number].code_len = ChipW'(code_len);
      cfgs[number].weil_mode = trk_weil_mode_e'(weil_mode);
      cfgs[number].weil_table = table_id[0];
      cfgs[number].mem_slot = MemSlotW'(slot);
      cfgs[number].weil_index = ChipW'(index);
      cfgs[number].weil_pos = ChipW'(pos);
      cfgs[number].start_chip = ChipW'(start_chip);
      cfgs[number].lfsr_a = '{
          taps: ChipW'(a_taps),
          init: ChipW'(a_init),
          out_mask: ChipW'(a_out),
          short_len: ChipW'(a_short)
      };
      cfgs[number].lfsr_b = '{
          taps: ChipW'(b_taps),
          init: ChipW'(b_init),
          out_mask: ChipW'(b_out),
          short_len: ChipW'(b_short)
      };
      seek_windows[number] = trk_chip_window_t'(seek_window);
    end
    $fclose(file);
  endtask

  // One code access, as ctrl makes it, with the wait counted
  task automatic code_access(input logic write, input trk_code_space_e space,
                             input int unsigned index, input logic [ApbDataW-1:0] wdata,
                             output logic [ApbDataW-1:0] rdata);
    int unsigned cycles;

    // Driven at the falling edge and sampled a little later, so that no
    // simulator orders the testbench against the clock edge differently
    @(negedge clk);
    code = '{write: write, space: space, index: CodeIndexW'(index), wdata: wdata, strb: 4'hF};
    code_valid = 1'b1;
    cycles = 1;
    #1;
    while (!code_ready) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    @(negedge clk);
    code_valid = 1'b0;
    rdata = '0;
    if (!write) begin
      while (!code_rvalid) begin
        @(negedge clk);
        cycles++;
        if (cycles > ApbWaitMax) begin
          fail($sformatf("code read of space %0d word %0d unanswered", space, index));
          return;
        end
      end
      rdata = code_rdata;
    end
    if (cycles > longest_wait) begin
      longest_wait = cycles;
    end
  endtask

  task automatic check_residue(input int unsigned table_id, input int unsigned index);
    logic [ApbDataW-1:0] value;
    code_access(1'b0, CODE_SPACE_RESIDUE, table_id * ResidueWords + index, '0, value);
    checks++;
    if (value !== residue[table_id][index]) begin
      fail(
          $sformatf(
          "RESIDUE[%0d][%0d] read %h, expected %h", table_id, index, value, residue[table_id][index]
          ));
    end
  endtask

  task automatic check_memory(input int unsigned index);
    logic [ApbDataW-1:0] value;
    code_access(1'b0, CODE_SPACE_MEM, index, '0, value);
    checks++;
    if (value !== memory[index]) begin
      fail($sformatf("MEMCODE word %0d read %h, expected %h", index, value, memory[index]));
    end
  endtask

  // Both tables build at once, each within its bound
  task automatic build_tables(input bit again);
    int unsigned cycles;
    bit [ResidueTables-1:0] done;
    bit [ResidueTables-1:0] seen;

    for (int t = 0; t < ResidueTables; t++) begin
      @(negedge clk);
      build = '{table_id: t[0], prime: ChipW'(primes[t])};
      build_valid = 1'b1;
      #1;
      while (!build_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      build_valid = 1'b0;
    end
    cycles = 1;
    done   = '0;
    seen   = '0;
    while (done != '1) begin
      @(negedge clk);
      cycles++;
      for (int t = 0; t < ResidueTables; t++) begin
        if (!seen[t]) begin
          seen[t] = table_status[t].building;
          if (seen[t] && table_status[t].valid) begin
            fail($sformatf("table %0d valid while it builds", t));
          end
        end else if (!done[t] && table_status[t].valid) begin
          done[t] = 1'b1;
          checks++;
          if (table_status[t].building || table_status[t].prime != ChipW'(primes[t])) begin
            fail($sformatf(
                 "table %0d valid with prime %0d building %b",
                 t,
                 table_status[t].prime,
                 table_status[t].building
                 ));
          end
          if (cycles > BuildClear + (primes[t] - 1) / 2 + BuildSlack) begin
            fail($sformatf("table %0d built in %0d cycles", t, cycles));
          end
          $display("table %0d, prime %0d, %s: valid after %0d cycles", t, primes[t],
                   again ? "rebuilt" : "built", cycles);
        end else if (!done[t] && !table_status[t].building) begin
          fail($sformatf("table %0d neither building nor valid", t));
        end
      end
      if (cycles > 20000) begin
        fail("tables never valid");
        return;
      end
    end
  endtask

  task automatic start_channels();
    int unsigned cycles;
    int unsigned limit;

    for (int unsigned number = 0; number < channels; number++) begin
      @(negedge clk);
      chan_start = '{channel: ChannelW'(number), tag: 2'd1, cfg: cfgs[number]};
      chan_start_valid = 1'b1;
      #1;
      while (!chan_start_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      chan_start_valid = 1'b0;
      cycles = 1;
      limit = cfgs[number].code_src == TRK_CODE_LFSR ? int'(cfgs[number].code_len) + SeekLimit
                                                     : SeekLimit;
      @(negedge clk);
      tags[number]   = 2'd1;
      states[number] = CH_ARMED;
      while (!(seek_done_valid && seek_done.channel == ChannelW'(number))) begin
        @(negedge clk);
        cycles++;
        if (cycles > limit + 8) begin
          fail($sformatf("channel %0d: no seek done within %0d cycles", number, limit));
          return;
        end
      end
      checks++;
      if (cycles > limit) begin
        fail($sformatf("channel %0d: seek took %0d cycles, bound %0d", number, cycles, limit));
      end
      if (cfgs[number].code_src != TRK_CODE_LFSR && cycles > longest_seek) begin
        longest_seek = cycles;
      end
      $display("channel %0d, source %0d, start chip %0d of %0d: seek done after %0d cycles", number,
               cfgs[number].code_src, cfgs[number].start_chip, cfgs[number].code_len, cycles);
      @(posedge clk);
      @(posedge clk);
    end
  endtask

  // Visit replay, one line a cycle
  task automatic run_visits();
    int file;
    int fields;
    int unsigned count;
    int unsigned fetch, fetch_ch, write, write_ch, line_start, line_step_valid, line_step, line_end;
    int unsigned check, expected;

    file   = open_case("cycles.txt");
    fields = $fscanf(file, "%h", count);
    for (int unsigned cycle = 0; cycle < count; cycle++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h",
          fetch,
          fetch_ch,
          write,
          write_ch,
          line_start,
          line_step_valid,
          line_step,
          line_end,
          check,
          expected
      );
      if (fields != 10) begin
        fail($sformatf("cycles.txt line %0d unparsed", cycle + 2));
        break;
      end
      access <= '{
          fetch: fetch[0],
          fetch_channel: ChannelW'(fetch_ch),
          write: write[0],
          write_channel: ChannelW'(write_ch)
      };
      visit_valid <= fetch[0];
      visit <= '{channel: ChannelW'(fetch_ch), tag: 2'd1, default: '0};
      start <= line_start[0];
      step_valid <= line_step_valid[0];
      step <= ChipStepW'(line_step);
      visit_end <= line_end[0];
      @(negedge clk);
      if (check != 0) begin
        checks++;
        if (window !== trk_chip_window_t'(expected)) begin
          fail($sformatf(
               "cycle %0d: window %b, expected %b", cycle, window, trk_chip_window_t'(expected)));
        end
      end
      @(posedge clk);
    end
    $fclose(file);
    access <= '0;
    visit_valid <= 1'b0;
    start <= 1'b0;
    step_valid <= 1'b0;
    visit_end <= 1'b0;
  endtask

  // APB reads of both code spaces while the visits run
  task automatic reads_during_visits(input int unsigned seed);
    int unsigned state;
    int unsigned keys  [$];

    state = seed;
    foreach (memory[index]) keys.push_back(index);
    while (!visits_done) begin
      state = state * 1103515245 + 12345;
      if (state[16] || keys.size() == 0) begin
        check_residue(state[20], state[31:23]);
      end else begin
        check_memory(keys[state[30:21]%keys.size()]);
      end
      repeat (state[19:17]) @(posedge clk);
    end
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
    tags = '0;
    states = {NumChannels{CH_STOPPED}};
    chan_start_valid = 1'b0;
    chan_start = '0;
    visit_valid = 1'b0;
    visit = '0;
    access = '0;
    start = 1'b0;
    step_valid = 1'b0;
    step = '0;
    visit_end = 1'b0;
    code_valid = 1'b0;
    code = '0;
    build_valid = 1'b0;
    build = '0;

    read_case();
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);

    checks++;
    if (table_status[0].valid || table_status[1].valid) begin
      fail("a table is valid after reset");
    end

    // Tables, built twice, and their words
    build_tables(1'b0);
    build_tables(1'b1);
    for (int t = 0; t < ResidueTables; t++) begin
      for (int i = 0; i < ResidueWords; i++) begin
        check_residue(t, i);
      end
    end

    // Memory codes, written and read back
    foreach (memory[index]) begin
      logic [ApbDataW-1:0] unused;
      code_access(1'b1, CODE_SPACE_MEM, index, memory[index], unused);
    end
    foreach (memory[index]) check_memory(index);

    start_channels();

    fork
      begin
        run_visits();
        visits_done = 1'b1;
      end
      reads_during_visits(seed);
    join

    $display("longest Weil or memory-code seek %0d cycles, longest code access %0d cycles",
             longest_seek, longest_wait);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
