// Top-level testbench: replays one case folder (+case=<dir>) against mrj_top

module tb_top;
  import mrj_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ApbWaitLimit = 4096;
  localparam longint unsigned DefaultWatchdog = 20_000_000;
  localparam int unsigned MaxGap = 3;
  localparam int unsigned PollInterval = 16;
  localparam logic [12:0] CtrlAddress = 13'h008;
  localparam logic [12:0] StatusAddress = 13'h00C;
  localparam logic [12:0] ErrCodeAddress = 13'h018;
  localparam logic [31:0] CtrlPush = 32'h1;
  localparam logic [31:0] CtrlCapture = 32'h8;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlPop = 32'h10;
  localparam logic [12:0] ResultFirst = 13'h100;
  localparam logic [12:0] ResultLast = 13'h128;
  localparam logic [12:0] ResultCycles = 13'h108;

  typedef string word_list_t[$];

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic sample_valid_i = 1'b0;
  logic [SampleW-1:0] sample_i = '0;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [ApbAddrW-1:0] paddr_i = '0;
  logic [ApbDataW-1:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic pready_o;
  logic [ApbDataW-1:0] prdata_o;
  logic pslverr_o;
  logic irq_o;

  mrj_top dut (
      .clk_i,
      .rst_ni,
      .sample_valid_i,
      .sample_i,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .irq_o
  );

  always #(HalfPeriod) clk_i = ~clk_i;

  // Cycle count and watchdog
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = DefaultWatchdog;
  string case_dir;
  bit verbose = 1'b0;
  string current_line = "";
  int line_number = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle));
    end
  end

  function automatic void fail(input string reason);
    $display("script line %0d: %s", line_number, current_line);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  // Internal reset, released on the second edge after rst_ni rises
  logic [1:0] reset_delay = '0;
  logic released;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_delay <= '0;
    end else begin
      reset_delay <= {reset_delay[0], 1'b1};
    end
  end

  assign released = reset_delay[1];

  // Output checks
  always @(posedge clk_i) begin
    if (!released && (pready_o !== 1'b0 || irq_o !== 1'b0)) begin
      fail("pready_o or irq_o not low during reset");
    end
    if (released && ($isunknown(irq_o) || $isunknown(pready_o))) begin
      fail("irq_o or pready_o unknown");
    end
  end

  // Cycle of the last rising edge of irq_o
  logic irq_previous = 1'b0;
  longint unsigned irq_rise_cycle = 0;
  int unsigned irq_rises = 0;

  always @(posedge clk_i) begin
    if (irq_o === 1'b1 && irq_previous !== 1'b1) begin
      irq_rise_cycle = cycle;
      irq_rises++;
    end
    irq_previous = irq_o;
  end

  // APB driver with random idle gaps
  bit skip_gap = 1'b0;

  function automatic int unsigned idle_gap();
    if (skip_gap) begin
      skip_gap = 1'b0;
      return 0;
    end
    if ($urandom_range(1, 0) == 0) begin
      return 0;
    end
    return $urandom_range(MaxGap, 1);
  endfunction

  // Bus driver
  //
  // Transfers change their request on rising edges only and this process applies it on the
  // falling edge after, so no two processes write the bus and none races the other.
  logic apb_active = 1'b0;
  logic request_enable = 1'b0;
  logic request_write = 1'b0;
  logic [ApbAddrW-1:0] request_address = '0;
  logic [ApbDataW-1:0] request_data = '0;
  logic [3:0] request_strobe = '0;
  logic [2:0] request_prot = '0;
  longint unsigned done_cycle = 0;
  longint unsigned push_cycle = 0;
  longint unsigned access_target = 0;
  longint unsigned mark_cycle = 0;

  always @(negedge clk_i) begin
    if (apb_active) begin
      psel_i <= 1'b1;
      penable_i <= request_enable;
      pwrite_i <= request_write;
      paddr_i <= request_address;
      pwdata_i <= request_data;
      pstrb_i <= request_strobe;
      pprot_i <= request_prot;
    end else begin
      psel_i <= 1'b0;
      penable_i <= 1'b0;
      pwrite_i <= 1'($urandom);
      paddr_i <= ApbAddrW'($urandom);
      pwdata_i <= $urandom;
      pstrb_i <= 4'($urandom);
      pprot_i <= 3'($urandom);
    end
  end

  // Leave the bus idle for at least one cycle and return on a rising edge
  task automatic apb_park();
    @(negedge clk_i);
    @(posedge clk_i);
  endtask

  task automatic apb_transfer(input logic write, input logic [ApbAddrW-1:0] address,
                              input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                              output logic [ApbDataW-1:0] read_data, output logic error);
    int unsigned gap;
    int unsigned waited;

    // An access timed by AFTER starts back to back, so that it completes in the target cycle
    if (access_target != 0) begin
      if (cycle + 2 > access_target) begin
        fail($sformatf("cycle %0d too late for an access in cycle %0d", cycle, access_target));
      end
      while (cycle + 2 < access_target) begin
        @(posedge clk_i);
      end
      skip_gap = 1'b1;
    end

    gap = idle_gap();
    repeat (gap) begin
      @(posedge clk_i);
    end

    // Setup phase
    request_enable = 1'b0;
    request_write = write;
    request_address = address;
    request_data = write ? data : $urandom;
    request_strobe = write ? strobe : 4'h0;
    request_prot = 3'($urandom);
    apb_active = 1'b1;
    @(posedge clk_i);

    // Access phase
    request_enable = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_o === 1'b1) begin
        break;
      end
      waited++;
      if (waited > ApbWaitLimit) begin
        fail($sformatf("no pready within %0d cycles at address 0x%03h", ApbWaitLimit, address));
      end
    end
    read_data = prdata_o;
    error = pslverr_o;
    apb_active = 1'b0;
    done_cycle = cycle;
    if (access_target != 0 && done_cycle != access_target) begin
      fail($sformatf("access completed in cycle %0d instead of %0d", done_cycle, access_target));
    end
    access_target = 0;
    if (write && address == CtrlAddress && data == CtrlPush && strobe == 4'hF && error === 1'b0) begin
      push_cycle = cycle;
    end
    if (verbose) begin
      $display("%0d: %s 0x%03h = 0x%08h, pslverr %b", cycle, write ? "write" : "read", address,
               write ? data : read_data, error);
    end
    if ($isunknown(error)) begin
      fail($sformatf("unknown pslverr at address 0x%03h", address));
    end
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] data,
                           input logic [3:0] strobe, input logic expect_error);
    logic [ApbDataW-1:0] unused;
    logic error;
    logic code_error;

    apb_transfer(1'b1, address, data, strobe, unused, error);
    if (error !== expect_error) begin
      apb_transfer(1'b0, ErrCodeAddress, '0, 4'h0, unused, code_error);
      $display("ERR_CODE after the write: %0d", unused);
      fail($sformatf("write 0x%03h = 0x%08h: pslverr %0d", address, data, error));
    end
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data,
                          output logic error);
    logic [ApbDataW-1:0] unused;

    unused = '0;
    apb_transfer(1'b0, address, unused, 4'h0, data, error);
  endtask

  // Sample-port driver
  logic [SampleW-1:0] stream_data[$];
  int unsigned stream_epoch = 0;
  int unsigned stream_sent = 0;
  logic stream_running = 1'b0;

  task automatic stream_samples(input int unsigned spacing_min, input int unsigned spacing_max,
                                input int unsigned epoch, input int first_gap);
    int unsigned gap;

    gap = first_gap >= 0 ? first_gap : $urandom_range(spacing_min - 1, 0);
    repeat (gap) begin
      @(negedge clk_i);
    end
    while (stream_sent < stream_data.size() && epoch == stream_epoch) begin
      @(negedge clk_i);
      if (epoch != stream_epoch) begin
        return;
      end
      sample_valid_i <= 1'b1;
      sample_i <= stream_data[stream_sent];
      stream_sent++;

      gap = $urandom_range(spacing_max, spacing_min);
      repeat (gap - 1) begin
        @(negedge clk_i);
        if (epoch != stream_epoch) begin
          return;
        end
        sample_valid_i <= 1'b0;
        sample_i <= SampleW'($urandom);
      end
    end

    @(negedge clk_i);
    if (epoch == stream_epoch) begin
      sample_valid_i <= 1'b0;
      stream_running = 1'b0;
    end
  endtask

  task automatic stream_start(input int unsigned spacing_min, input int unsigned spacing_max,
                              input int first_gap = -1);
    int unsigned epoch;

    if (spacing_min == 0 || spacing_max < spacing_min) begin
      fail("bad strobe spacing");
    end
    stream_epoch++;
    epoch = stream_epoch;
    stream_running = 1'b1;
    stream_sent = 0;
    fork
      stream_samples(spacing_min, spacing_max, epoch, first_gap);
    join_none
  endtask

  task automatic stream_stop();
    stream_epoch++;
    stream_running = 1'b0;
    sample_valid_i <= 1'b0;
  endtask

  task automatic load_samples(input string file_name);
    int handle;
    string text;
    int value;
    int line = 0;

    stream_stop();
    stream_data.delete();
    handle = $fopen({case_dir, "/", file_name}, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open %s/%s", case_dir, file_name));
    end
    forever begin
      if ($fgets(text, handle) == 0) begin
        break;
      end
      line++;
      if (text.len() >= 2 && text.substr(0, 1) == "//") begin
        continue;
      end
      if ($sscanf(text, "%h", value) != 1 || value < 0 || value > 15) begin
        fail($sformatf("%s line %0d: not a sample", file_name, line));
      end
      stream_data.push_back(SampleW'(value));
    end
    $fclose(handle);
    if (stream_data.size() == 0) begin
      fail($sformatf("%s holds no samples", file_name));
    end
  endtask

  // Script parsing
  function automatic word_list_t split_words(input string text);
    word_list_t words;
    string word = "";

    for (int i = 0; i < text.len(); i++) begin
      byte character;
      character = text[i];
      if (character == "#") begin
        break;
      end
      // Control characters by code, as one simulator reads the escape "\r" as a plain r
      if (character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13) begin
        if (word.len() > 0) begin
          words.push_back(word);
        end
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() > 0) begin
      words.push_back(word);
    end
    return words;
  endfunction

  function automatic int register_offset(input string name);
    case (name)
      "ID": return 'h000;
      "BUILD": return 'h004;
      "CTRL": return 'h008;
      "STATUS": return 'h00C;
      "IRQ_STATUS": return 'h010;
      "IRQ_ENABLE": return 'h014;
      "ERR_CODE": return 'h018;
      "FLUSH_COUNT": return 'h01C;
      "CAP_LEN": return 'h020;
      "CAP_TAG": return 'h024;
      "CAP_COUNT": return 'h028;
      "SAMPLE_COUNT": return 'h02C;
      "TABLE_PRIME": return 'h030;
      "JOB_TAG": return 'h040;
      "JOB_MODE": return 'h044;
      "CODE_LEN": return 'h048;
      "LFSR_A_TAPS": return 'h04C;
      "LFSR_A_INIT": return 'h050;
      "LFSR_A_OUT": return 'h054;
      "LFSR_A_SHORT": return 'h058;
      "LFSR_B_TAPS": return 'h05C;
      "LFSR_B_INIT": return 'h060;
      "LFSR_B_OUT": return 'h064;
      "LFSR_B_SHORT": return 'h068;
      "WEIL_PRIME": return 'h06C;
      "WEIL_INDEX": return 'h070;
      "WEIL_POS": return 'h074;
      "SEGMENTS": return 'h078;
      "REPEATS": return 'h07C;
      "WINDOW_OFFSET": return 'h080;
      "CARR_START": return 'h084;
      "CARR_STEP": return 'h088;
      "CODE_START": return 'h08C;
      "CODE_STEP": return 'h090;
      "FREQ": return 'h094;
      "PHASE": return 'h098;
      "SHIFTS": return 'h09C;
      "EXCLUSION": return 'h0A0;
      "THRESH": return 'h0A4;
      "RES_INFO": return 'h100;
      "RES_NOISE": return 'h104;
      "RES_CYCLES": return 'h108;
      "RES_PEAK0_VALUE": return 'h10C;
      "RES_PEAK0_POS": return 'h110;
      "RES_PEAK1_VALUE": return 'h114;
      "RES_PEAK1_POS": return 'h118;
      "RES_PEAK2_VALUE": return 'h11C;
      "RES_PEAK2_POS": return 'h120;
      "RES_PEAK3_VALUE": return 'h124;
      "RES_PEAK3_POS": return 'h128;
      default: return -1;
    endcase
  endfunction

  function automatic string register_name(input logic [ApbAddrW-1:0] address);
    case (address)
      'h100:   return "RES_INFO";
      'h104:   return "RES_NOISE";
      'h108:   return "RES_CYCLES";
      'h10C:   return "RES_PEAK0_VALUE";
      'h110:   return "RES_PEAK0_POS";
      'h114:   return "RES_PEAK1_VALUE";
      'h118:   return "RES_PEAK1_POS";
      'h11C:   return "RES_PEAK2_VALUE";
      'h120:   return "RES_PEAK2_POS";
      'h124:   return "RES_PEAK3_VALUE";
      'h128:   return "RES_PEAK3_POS";
      default: return $sformatf("0x%03h", address);
    endcase
  endfunction

  function automatic bit parse_number(input string word, output longint unsigned value);
    int base = 10;
    int first = 0;

    value = 0;
    if (word.len() > 2 && word[0] == "0" && (word[1] == "x" || word[1] == "X")) begin
      base  = 16;
      first = 2;
    end
    if (word.len() <= first) begin
      return 1'b0;
    end
    for (int i = first; i < word.len(); i++) begin
      byte character;
      int  digit;
      character = word[i];
      if (character >= "0" && character <= "9") begin
        digit = int'(character) - int'("0");
      end else if (base == 16 && character >= "a" && character <= "f") begin
        digit = int'(character) - int'("a") + 10;
      end else if (base == 16 && character >= "A" && character <= "F") begin
        digit = int'(character) - int'("A") + 10;
      end else if (character == "_") begin
        continue;
      end else begin
        return 1'b0;
      end
      value = value * longint'(base) + longint'(digit);
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned number_of(input word_list_t words, input int index);
    longint unsigned value;

    if (index >= words.size()) begin
      fail($sformatf("missing argument %0d", index));
    end
    if (!parse_number(words[index], value)) begin
      fail($sformatf("not a number: %s", words[index]));
    end
    return value;
  endfunction

  function automatic logic [ApbAddrW-1:0] address_of(input word_list_t words, input int index);
    int offset;

    if (index >= words.size()) begin
      fail("missing address");
    end
    offset = register_offset(words[index]);
    if (offset >= 0) begin
      return ApbAddrW'(offset);
    end
    return ApbAddrW'(number_of(words, index));
  endfunction

  function automatic void expect_count(input word_list_t words, input int minimum,
                                       input int maximum);
    if (words.size() < minimum || words.size() > maximum) begin
      fail($sformatf("%s takes %0d to %0d arguments", words[0], minimum - 1, maximum - 1));
    end
  endfunction

  // Scoreboard of one result
  logic [31:0] result_expected[logic [12:0]];
  logic [31:0] result_mask[logic [12:0]];
  longint unsigned cycles_limit = 0;
  int unsigned results_checked = 0;

  // Other outcomes a result may take, one set per EXPECT_OR
  typedef struct {
    int unsigned outcome;
    logic [12:0] address;
    logic [31:0] value;
    logic [31:0] mask;
  } outcome_field_t;
  outcome_field_t outcome_fields[$];
  int unsigned outcomes = 0;

  function automatic void close_outcome();
    foreach (result_expected[address]) begin
      outcome_fields.push_back('{outcomes, address, result_expected[address], result_mask[address]});
    end
    result_expected.delete();
    result_mask.delete();
    outcomes++;
  endfunction

  task automatic check_result();
    logic [31:0] value;
    logic [31:0] mask;
    logic error;
    int mismatches = 0;
    longint unsigned measured;

    for (int offset = int'(ResultFirst); offset <= int'(ResultLast); offset += 4) begin
      logic [12:0] address;
      address = 13'(offset);
      apb_read(address, value, error);
      if (error !== 1'b0) begin
        fail($sformatf("result read at 0x%03h refused", address));
      end
      if (address == ResultCycles) begin
        measured = longint'(value);
      end
      if ($isunknown(value)) begin
        $display("result %s: unknown bits in 0x%08h", register_name(address), value);
        mismatches++;
      end else if (result_expected.exists(address)) begin
        mask = result_mask[address];
        if ((value & mask) !== (result_expected[address] & mask)) begin
          $display("result %s: got 0x%08h, expected 0x%08h (mask 0x%08h)", register_name(address),
                   value, result_expected[address], mask);
          mismatches++;
        end
      end
    end
    $display("result %0d checked: RES_CYCLES = %0d", results_checked, measured);
    if (cycles_limit != 0) begin
      $display("RES_CYCLES %0d against a limit of %0d", measured, cycles_limit);
      if (measured > cycles_limit) begin
        fail($sformatf("RES_CYCLES %0d above %0d", measured, cycles_limit));
      end
    end
    if (mismatches > 0) begin
      fail($sformatf("%0d result fields differ from the model", mismatches));
    end
    apb_write(CtrlAddress, CtrlPop, 4'hF, 1'b0);
    result_expected.delete();
    result_mask.delete();
    cycles_limit = 0;
    results_checked++;
  endtask

  // Abort and reset timing relative to the last push
  localparam longint unsigned IrqLag = 3;
  longint unsigned job_span = 0;
  longint unsigned abort_cycle = 0;

  task automatic wait_irq_rise(input longint unsigned after, input longint unsigned limit);
    apb_park();
    while (!(irq_rises > 0 && irq_rise_cycle > after)) begin
      @(posedge clk_i);
      if (cycle - after > limit) begin
        fail("no interrupt in time");
      end
    end
  endtask

  // Target cycle of "push n" or "end n": n cycles after the last push or before its span ends
  function automatic longint unsigned target_cycle(input word_list_t words);
    longint unsigned offset;

    offset = number_of(words, 2);
    case (words[1])
      "push": return push_cycle + offset;
      "end": begin
        if (job_span == 0 || offset > job_span) begin
          fail("no span measured or offset beyond it");
        end
        return push_cycle + job_span - offset;
      end
      default: fail($sformatf("unknown reference %s", words[1]));
    endcase
    return 0;
  endfunction

  // Case interpreter
  task automatic run_command(input word_list_t words);
    string command = words[0];
    logic [ApbAddrW-1:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    logic error;
    longint unsigned limit;
    longint unsigned start;
    int count;
    int spacing_min;
    int spacing_max;
    logic [3:0] strobe;
    logic expect_error;
    longint unsigned target;

    case (command)
      "W": begin
        expect_count(words, 3, 4);
        address = address_of(words, 1);
        data = 32'(number_of(words, 2));
        strobe = words.size() > 3 ? 4'(number_of(words, 3)) : 4'hF;
        apb_write(address, data, strobe, 1'b0);
      end

      "WE": begin
        expect_count(words, 4, 5);
        address = address_of(words, 1);
        data = 32'(number_of(words, 2));
        expect_error = 1'(number_of(words, 3));
        strobe = words.size() > 4 ? 4'(number_of(words, 4)) : 4'hF;
        apb_write(address, data, strobe, expect_error);
      end

      "R", "RE": begin
        expect_count(words, 3, command == "RE" ? 5 : 4);
        address = address_of(words, 1);
        data = 32'(number_of(words, 2));
        mask = words.size() > 3 ? 32'(number_of(words, 3)) : '1;
        expect_error = command == "RE" ? 1'(number_of(words, 4)) : 1'b0;
        apb_read(address, value, error);
        if (error !== expect_error) begin
          fail($sformatf("read 0x%03h: pslverr %0d", address, error));
        end
        // Never-written RAM words read unknown, so only the compared bits must be known
        if ($isunknown(value & mask) || (value & mask) !== (data & mask)) begin
          fail($sformatf("read 0x%03h: got 0x%08h, expected 0x%08h", address, value, data));
        end
      end

      "CAPTURE": begin
        // CAPTURE file spacing_min [spacing_max [first_gap]]
        expect_count(words, 3, 5);
        spacing_min = int'(number_of(words, 2));
        spacing_max = int'(number_of(words, words.size() > 3 ? 3 : 2));
        count = words.size() > 4 ? int'(number_of(words, 4)) : -1;
        load_samples(words[1]);
        apb_write(CtrlAddress, CtrlCapture, 4'hF, 1'b0);
        stream_start(spacing_min, spacing_max, count);
      end

      "STROBES": begin
        expect_count(words, 3, 4);
        count = int'(number_of(words, 1));
        spacing_min = int'(number_of(words, 2));
        spacing_max = int'(number_of(words, words.size() - 1));
        stream_stop();
        stream_data.delete();
        repeat (count) begin
          stream_data.push_back(SampleW'($urandom));
        end
        stream_start(spacing_min, spacing_max);
      end

      "WAIT_STREAM": begin
        expect_count(words, 2, 2);
        limit = number_of(words, 1);
        start = cycle;
        while (stream_running) begin
          @(posedge clk_i);
          if (cycle - start > limit) begin
            fail("sample stream not finished in time");
          end
        end
      end

      "WAIT_STATUS": begin
        expect_count(words, 4, 4);
        mask  = 32'(number_of(words, 1));
        data  = 32'(number_of(words, 2));
        limit = number_of(words, 3);
        start = cycle;
        forever begin
          apb_read(StatusAddress, value, error);
          if ($isunknown(value) || error !== 1'b0) begin
            fail($sformatf("STATUS read 0x%08h, pslverr %b", value, error));
          end
          if ((value & mask) == data) begin
            break;
          end
          repeat (PollInterval) begin
            @(posedge clk_i);
          end
          if (cycle - start > limit) begin
            fail($sformatf("STATUS 0x%08h, waited for 0x%08h in 0x%08h", value, data, mask));
          end
        end
      end

      "WAIT_IRQ": begin
        expect_count(words, 2, 2);
        limit = number_of(words, 1);
        start = cycle;
        apb_park();
        while (irq_o !== 1'b1) begin
          @(posedge clk_i);
          if (cycle - start > limit) begin
            fail("no interrupt in time");
          end
        end
      end

      "IRQ": begin
        expect_count(words, 2, 2);
        apb_park();
        if (irq_o !== 1'(number_of(words, 1))) begin
          fail($sformatf("irq_o is %b", irq_o));
        end
      end

      "EXPECT_RES": begin
        expect_count(words, 3, 4);
        address = address_of(words, 1);
        result_expected[address] = 32'(number_of(words, 2));
        result_mask[address] = words.size() > 3 ? 32'(number_of(words, 3)) : '1;
      end

      "CYCLES_MAX": begin
        expect_count(words, 2, 2);
        cycles_limit = number_of(words, 1);
      end

      "CHECK_RESULT": begin
        expect_count(words, 1, 1);
        check_result();
      end

      "IDLE": begin
        expect_count(words, 2, 2);
        count = int'(number_of(words, 1));
        apb_park();
        repeat (count) begin
          @(posedge clk_i);
        end
      end

      "RESET": begin
        expect_count(words, 2, 2);
        apb_park();
        stream_stop();
        limit = number_of(words, 1);
        rst_ni <= 1'b0;
        fork
          begin
            repeat (int'(limit)) begin
              @(negedge clk_i);
            end
            rst_ni <= 1'b1;
          end
        join_none
      end

      "ABORT": begin
        expect_count(words, 1, 1);
        apb_write(CtrlAddress, CtrlAbort, 4'hF, 1'b0);
      end

      "WATCHDOG": begin
        expect_count(words, 2, 2);
        watchdog_limit = number_of(words, 1);
      end

      "SPAN": begin
        expect_count(words, 2, 2);
        limit = number_of(words, 1);
        wait_irq_rise(push_cycle, limit);
        job_span = irq_rise_cycle - push_cycle;
        $display("job span: %0d cycles from the push to irq_o", job_span);
      end

      "WAIT_UNTIL": begin
        expect_count(words, 3, 3);
        target = target_cycle(words);
        apb_park();
        if (cycle > target) begin
          fail($sformatf("cycle %0d already past the target %0d", cycle, target));
        end
        while (cycle < target) begin
          @(posedge clk_i);
        end
      end

      "ABORT_AT": begin
        expect_count(words, 3, 3);
        target = target_cycle(words);
        if (target == 0) begin
          fail("abort timed for cycle 0");
        end
        // Timed like AFTER, so the abort completes exactly in the target cycle
        access_target = target;
        apb_write(CtrlAddress, CtrlAbort, 4'hF, 1'b0);
        abort_cycle = done_cycle;
        if (verbose) begin
          $display("abort completed in cycle %0d, %0d after the push", abort_cycle,
                   abort_cycle - push_cycle);
        end
      end

      "ABORT_RESULT": begin
        expect_count(words, 2, 2);
        limit = number_of(words, 1);
        apb_park();
        // A result written before the abort completed counts as in time
        while (!(irq_rises > 0 && irq_rise_cycle > push_cycle)) begin
          @(posedge clk_i);
          if (cycle - abort_cycle > limit + IrqLag) begin
            fail($sformatf("no result within %0d cycles of the abort", limit));
          end
        end
        if (irq_rise_cycle > abort_cycle) begin
          $display("result %0d cycles after the abort", irq_rise_cycle - abort_cycle);
          if (irq_rise_cycle - abort_cycle > limit + IrqLag) begin
            fail($sformatf("result %0d cycles after the abort", irq_rise_cycle - abort_cycle));
          end
        end
      end

      "CHECK_RESULT_OR_ABORTED": begin
        expect_count(words, 1, 1);
        apb_read(ResultFirst, value, error);
        if (error !== 1'b0 || $isunknown(value)) begin
          fail($sformatf("RES_INFO read 0x%08h, pslverr %b", value, error));
        end
        if (value[18:16] == 3'd1) begin
          $display("result %0d: aborted", results_checked);
          data = result_expected[ResultFirst];
          result_expected.delete();
          result_mask.delete();
          result_expected[ResultFirst] = {data[31:19], 3'd1, data[15:0]};
          result_mask[ResultFirst] = 32'h8007FFFF;
        end else begin
          $display("result %0d: not aborted", results_checked);
        end
        check_result();
      end

      "EXPECT_OR": begin
        expect_count(words, 1, 1);
        close_outcome();
      end

      "CHECK_RESULT_ANY": begin
        expect_count(words, 1, 1);
        close_outcome();
        apb_read(ResultFirst, value, error);
        if (error !== 1'b0 || $isunknown(value)) begin
          fail($sformatf("RES_INFO read 0x%08h, pslverr %b", value, error));
        end
        // Take the first outcome whose RES_INFO matches in its status field
        count = -1;
        foreach (outcome_fields[i]) begin
          if (count < 0 && outcome_fields[i].address == ResultFirst &&
              value[18:16] == outcome_fields[i].value[18:16]) begin
            count = int'(outcome_fields[i].outcome);
          end
        end
        if (count < 0) begin
          fail($sformatf("RES_INFO 0x%08h matches no expected outcome", value));
        end
        foreach (outcome_fields[i]) begin
          if (outcome_fields[i].outcome == count) begin
            result_expected[outcome_fields[i].address] = outcome_fields[i].value;
            result_mask[outcome_fields[i].address] = outcome_fields[i].mask;
          end
        end
        outcome_fields.delete();
        outcomes = 0;
        $display("result %0d: status %0d", results_checked, value[18:16]);
        check_result();
      end

      "MARK": begin
        expect_count(words, 1, 1);
        mark_cycle = done_cycle;
      end

      // AFTER n [mark]: the next access completes n cycles after the last one or after MARK
      "AFTER": begin
        expect_count(words, 2, 3);
        if (words.size() > 2 && words[2] != "mark") begin
          fail($sformatf("unknown reference %s", words[2]));
        end
        access_target = (words.size() > 2 ? mark_cycle : done_cycle) + number_of(words, 1);
      end

      "NOGAP": begin
        expect_count(words, 1, 1);
        skip_gap = 1'b1;
      end

      "RESET_EDGE": begin
        expect_count(words, 3, 3);
        count = int'(number_of(words, 1));
        data = 32'(number_of(words, 2));
        if (count < 1) begin
          fail("RESET_EDGE needs at least one cycle");
        end
        apb_park();
        stream_stop();
        rst_ni <= 1'b0;
        repeat (count) begin
          @(posedge clk_i);
        end
        // rst_ni rises on the next falling edge, together with the next transfer's setup
        fork
          begin
            @(negedge clk_i);
            rst_ni <= 1'b1;
            if (data[0]) begin
              sample_valid_i <= 1'b1;
              sample_i <= SampleW'($urandom);
              @(negedge clk_i);
              sample_valid_i <= 1'b0;
            end
          end
        join_none
        skip_gap = 1'b1;
      end

      "PRINT": begin
        $display("%s", current_line);
      end

      default: begin
        fail($sformatf("unknown command %s", command));
      end
    endcase
  endtask

  initial begin
    int handle;
    string text;
    word_list_t words;
    longint unsigned plusarg_limit;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("TEST FAILED: no +case=<dir>");
      $fatal(1, "no case");
    end
    void'($value$plusargs("verbose=%d", verbose));
    if ($value$plusargs("max_cycles=%d", plusarg_limit)) begin
      watchdog_limit = plusarg_limit;
    end
    handle = $fopen({case_dir, "/script.txt"}, "r");
    if (handle == 0) begin
      $display("TEST FAILED: cannot open %s/script.txt", case_dir);
      $fatal(1, "no script");
    end
    $display("case %s, %0d branches", case_dir, NumBranches);

    // Start high so the asynchronous reset sees an edge
    rst_ni <= 1'b0;
    repeat (5) begin
      @(negedge clk_i);
    end
    rst_ni <= 1'b1;
    wait (released);

    forever begin
      if ($fgets(text, handle) == 0) begin
        break;
      end
      line_number++;
      current_line = text;
      if (text.len() > 0 && text[text.len()-1] == 8'd10) begin
        current_line = text.substr(0, text.len() - 2);
      end
      words = split_words(text);
      if (words.size() > 0) begin
        run_command(words);
      end
    end
    $fclose(handle);

    apb_park();
    repeat (4) begin
      @(negedge clk_i);
    end
    $display("simulated cycles: %0d, results checked: %0d", cycle, results_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
