// Tracking engine top-level testbench, replays one case folder (+case=<dir>)

module tb_trk_top;
  import mrj_trk_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned DrainCycles = 40_000;
  localparam int unsigned QuietCycles = 2_000;
  localparam int unsigned FetchToWriteBack = VisitLead + VisitClocksCut + WriteBackDelay;
  localparam int unsigned OffsetsRequired = VisitLead + VisitClocks + WriteBackDelay;
  localparam logic [ApbAddrW-1:0] ChannelCommand = 16'h000C;
  localparam logic [ApbAddrW-1:0] IrqStatus = 16'h0014;
  localparam logic [ApbAddrW-1:0] ErrCode = 16'h001C;
  localparam logic [ApbAddrW-1:0] RateRegister = 16'h0020;
  localparam logic [ApbAddrW-1:0] TicCount = 16'h0030;
  localparam logic [ApbAddrW-1:0] TicSample = 16'h0034;
  localparam logic [ApbAddrW-1:0] VisitMax = 16'h0050;
  localparam logic [ApbAddrW-1:0] UpdateMax = 16'h0054;
  localparam logic [ApbAddrW-1:0] StatusBase = 16'h4000;
  localparam logic [ApbAddrW-1:0] EventsOffset = 16'h0004;
  localparam int unsigned ChannelStride = 128;

  typedef string tokens_t[$];
  typedef longint values_t[$];

  // Kinds of expected lines, each with its own stream
  typedef enum int {
    KIND_RESP,
    KIND_RECORD,
    KIND_INTERVAL,
    KIND_UPDATE,
    KIND_DATA,
    KIND_MEAS,
    KIND_TIC,
    KIND_VISIT,
    KIND_REGISTER,
    KIND_EVENT,
    KIND_PROTOCOL
  } kind_e;

  localparam int unsigned NumKinds = 11;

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

  mrj_trk_top dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

  always #(HalfPeriod) clk_i = ~clk_i;

  // Cycle count and watchdog
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 0;
  string case_dir;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Mismatch bookkeeping
  int unsigned mismatches[NumKinds];
  int unsigned checked[NumKinds];

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_RESP: return "RESP";
      KIND_RECORD: return "RECORD";
      KIND_INTERVAL: return "INTERVAL";
      KIND_UPDATE: return "UPDATE";
      KIND_DATA: return "DATA";
      KIND_MEAS: return "MEAS";
      KIND_TIC: return "TIC";
      KIND_VISIT: return "VISIT";
      KIND_REGISTER: return "REGISTER";
      KIND_EVENT: return "EVENT";
      default: return "PROTOCOL";
    endcase
  endfunction

  function automatic void mismatch(kind_e kind, string text);
    if (mismatches[kind] == 0) begin
      $display("%0d: first %s mismatch: %s", cycle, kind_name(kind), text);
    end
    mismatches[kind]++;
  endfunction

  function automatic void fatal_error(string text);
    $display("%0d: %s", cycle, text);
    $display("TEST FAILED: %s", text);
    $fatal(1, "%s", text);
  endfunction

  // Line parsing

  function automatic tokens_t split(string line);
    tokens_t words;
    string word = "";

    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
        if (word.len() > 0) begin
          words.push_back(word);
        end
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) begin
      words.push_back(word);
    end
    return words;
  endfunction

  function automatic bit is_any(string token);
    return token == "x";
  endfunction

  function automatic longint number(string token);
    logic [63:0] hex_value;
    longint value;

    hex_value = '0;
    value = 0;
    if (token.len() > 2 && token.substr(0, 1) == "0x") begin
      void'($sscanf(token.substr(2, token.len() - 1), "%h", hex_value));
      return longint'(hex_value);
    end
    if (token.len() > 1 && token[0] == "-") begin
      void'($sscanf(token.substr(1, token.len() - 1), "%d", value));
      return -value;
    end
    void'($sscanf(token, "%d", value));
    return value;
  endfunction

  function automatic string join_values(values_t values);
    string text = "";

    foreach (values[i]) begin
      text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    end
    return text;
  endfunction

  // Compares the fields after the line's keyword with the observed values. A token whose bit
  // is set in skip has no observed value, and "x" matches anything.
  function automatic bit fields_match(string line, values_t got, int unsigned skip);
    tokens_t tokens;
    int field;

    tokens = split(line);
    field = 0;
    for (int index = 1; index < tokens.size(); index++) begin
      if (tokens[index] == "uncertain" || skip[index]) begin
        continue;
      end
      if (field >= got.size()) begin
        return 1'b0;
      end
      if (!is_any(tokens[index]) && number(tokens[index]) != got[field]) begin
        return 1'b0;
      end
      field++;
    end
    return field == got.size();
  endfunction

  // Case files
  logic [SampleW-1:0] samples[$];
  longint op_time[$];
  bit op_write[$];
  logic [ApbAddrW-1:0] op_address[$];
  logic [ApbDataW-1:0] op_data[$];
  logic [3:0] op_strobe[$];
  string resp_lines[$];
  string record_lines[$];
  string interval_lines[$];
  string update_lines[$];
  string data_lines[$];
  string event_lines[$];
  string tic_lines[$];
  string meas_lines[string];
  int unsigned case_channels;
  int unsigned case_lanes;
  int unsigned case_rate;
  int unsigned spacing;

  function automatic int open_file(string name);
    int handle;

    handle = $fopen({case_dir, "/", name}, "r");
    if (handle == 0) begin
      fatal_error($sformatf("cannot open %s/%s", case_dir, name));
    end
    return handle;
  endfunction

  task automatic load_samples();
    int handle;
    string text;
    logic [SampleW-1:0] value;

    handle = open_file("samples.hex");
    while ($fgets(text, handle) != 0) begin
      if (text.len() < 1 || text.substr(0, 1) == "//") begin
        continue;
      end
      if ($sscanf(text, "%h", value) != 1) begin
        fatal_error($sformatf("unparsed sample line: %s", text));
      end
      samples.push_back(value);
    end
    $fclose(handle);
  endtask

  task automatic load_stimulus();
    int handle;
    string text;
    tokens_t tokens;

    handle = open_file("stimulus.txt");
    while ($fgets(text, handle) != 0) begin
      if (text.len() >= 2 && text.substr(0, 1) == "//") begin
        continue;
      end
      tokens = split(text);
      if (tokens.size() == 0) begin
        continue;
      end
      if (tokens[0] == "BUILD" && tokens.size() == 3) begin
        case_channels = int'(number(tokens[1]));
        case_lanes = int'(number(tokens[2]));
      end else if (tokens[0] == "RATE" && tokens.size() == 2) begin
        case_rate = int'(number(tokens[1]));
      end else if (tokens[0] == "W" && tokens.size() == 5) begin
        op_time.push_back(number(tokens[1]));
        op_write.push_back(1'b1);
        op_address.push_back(ApbAddrW'(number(tokens[2])));
        op_data.push_back(ApbDataW'(number(tokens[3])));
        op_strobe.push_back(4'(number(tokens[4])));
      end else if (tokens[0] == "R" && tokens.size() == 3) begin
        op_time.push_back(number(tokens[1]));
        op_write.push_back(1'b0);
        op_address.push_back(ApbAddrW'(number(tokens[2])));
        op_data.push_back('0);
        op_strobe.push_back(4'h0);
      end else begin
        fatal_error($sformatf("unparsed stimulus line: %s", text));
      end
    end
    $fclose(handle);
  endtask

  task automatic load_expected();
    int handle;
    string text;
    tokens_t tokens;

    handle = open_file("expected.txt");
    while ($fgets(text, handle) != 0) begin
      if (text.len() >= 2 && text.substr(0, 1) == "//") begin
        continue;
      end
      tokens = split(text);
      if (tokens.size() == 0) begin
        continue;
      end
      text = tokens[0];
      foreach (tokens[i]) begin
        if (i > 0) begin
          text = {text, " ", tokens[i]};
        end
      end
      case (tokens[0])
        "RESP": resp_lines.push_back(text);
        "RECORD": record_lines.push_back(text);
        "INTERVAL": interval_lines.push_back(text);
        "UPDATE": update_lines.push_back(text);
        "DATA": data_lines.push_back(text);
        "EVENT": event_lines.push_back(text);
        "TIC": tic_lines.push_back(text);
        "MEAS": meas_lines[$sformatf("%0d.%0d", number(tokens[1]), number(tokens[2]))] = text;
        default: fatal_error($sformatf("unparsed expected line: %s", text));
      endcase
    end
    $fclose(handle);
    if (resp_lines.size() != op_time.size()) begin
      fatal_error($sformatf("%0d operations but %0d RESP lines", op_time.size(), resp_lines.size()));
    end
  endtask

  // APB protocol checks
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

  ReadyLowInReset :
  assert property (@(posedge clk_i) !released |-> pready_o === 1'b0 && irq_o === 1'b0)
  else mismatch(KIND_PROTOCOL, "pready_o or irq_o not low during reset");

  ReadyKnown :
  assert property (@(posedge clk_i) released |-> !$isunknown(pready_o) && !$isunknown(irq_o))
  else mismatch(KIND_PROTOCOL, "pready_o or irq_o unknown");

  // The configuration, measurement and code RAMs are not reset, so a word that
  // was never written whole reads back unknown there; the RESP check compares
  // those reads
  function automatic bit unreset_window(logic [15:0] address);
    return (address >= 16'h2000 && address < 16'h4000) ||
        (address >= 16'h4000 && address < 16'h6000 && address[6:0] >= 7'h20) || address >= 16'h8000;
  endfunction

  ReadDataKnown :
  assert property (@(posedge clk_i) disable iff (!released)
                   psel_i && penable_i && !pwrite_i && pready_o && !unreset_window(paddr_i)
                   |-> !$isunknown(prdata_o))
  else mismatch(KIND_PROTOCOL, $sformatf("prdata_o unknown at a read of 0x%04h", paddr_i));

  ErrorOnlyWithReady :
  assert property (@(posedge clk_i) disable iff (!released)
                   psel_i && penable_i && pslverr_o |-> pready_o)
  else mismatch(KIND_PROTOCOL, "pslverr_o without pready_o");

  ErrorKnown :
  assert property (@(posedge clk_i) disable iff (!released)
                   psel_i && penable_i && pready_o |-> !$isunknown(pslverr_o))
  else mismatch(KIND_PROTOCOL, "pslverr_o unknown at a completion");

  // APB driver
  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] address,
                            input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                            output logic [ApbDataW-1:0] read_data, output logic error);
    int unsigned waited;

    repeat ($urandom_range(2, 0)) begin
      @(negedge clk_i);
    end

    // Setup phase
    @(negedge clk_i);
    psel_i <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i <= write;
    paddr_i <= address;
    pwdata_i <= write ? data : ApbDataW'($urandom);
    pstrb_i <= write ? strobe : 4'h0;
    pprot_i <= 3'($urandom);

    // Access phase, wait states counted from the first access cycle
    @(negedge clk_i);
    penable_i <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_o === 1'b1) begin
        break;
      end
      waited++;
      if (released && waited > ApbWaitMax) begin
        fatal_error($sformatf("access to 0x%04h not complete after %0d wait states", address, waited));
      end
    end
    read_data = prdata_o;
    error = pslverr_o;

    @(negedge clk_i);
    psel_i <= 1'b0;
    penable_i <= 1'b0;
    pwrite_i <= 1'($urandom);
    paddr_i <= ApbAddrW'($urandom);
    pwdata_i <= $urandom;
    pstrb_i <= 4'($urandom);
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data);
    logic error;

    apb_access(1'b0, address, '0, 4'h0, data, error);
    if (error !== 1'b0) begin
      mismatch(KIND_REGISTER, $sformatf("read of 0x%04h refused", address));
    end
  endtask

  // Replays operation index and checks it against its RESP line
  bit saw_refusal = 1'b0;

  task automatic replay_op(int index);
    logic [ApbDataW-1:0] read_data;
    logic [ApbDataW-1:0] code;
    logic error;
    tokens_t tokens;
    int unsigned expected_code;

    apb_access(op_write[index], op_address[index], op_data[index], op_strobe[index], read_data, error);
    tokens = split(resp_lines[index]);
    expected_code = int'(number(tokens[4]));
    checked[KIND_RESP]++;
    if (int'(number(tokens[1])) != index || number(tokens[3]) != longint'(op_address[index])) begin
      fatal_error($sformatf("RESP line %0d does not belong to operation %0d: %s", index, index,
                            resp_lines[index]));
    end
    if (error !== (expected_code != 0)) begin
      mismatch(KIND_RESP, $sformatf(
               "operation %0d (%s 0x%04h = 0x%08h, sample %0d): pslverr %b, expected error code %0d",
               index, op_write[index] ? "W" : "R", op_address[index], op_data[index],
               op_time[index], error, expected_code));
    end
    if (expected_code != 0) begin
      saw_refusal = 1'b1;
    end
    if (!op_write[index] && !is_any(tokens[5]) && read_data !== ApbDataW'(number(tokens[5]))) begin
      mismatch(KIND_RESP, $sformatf("operation %0d (R 0x%04h, sample %0d): read 0x%08h, expected %s",
                                    index, op_address[index], op_time[index], read_data, tokens[5]));
    end

    // The refusal reason is read back at once
    if (error === 1'b1) begin
      apb_read(ErrCode, code);
      if (code[3:0] != 4'(expected_code)) begin
        mismatch(KIND_RESP, $sformatf("operation %0d (%s 0x%04h, sample %0d): ERR_CODE %0d, expected %0d",
                                      index, op_write[index] ? "W" : "R", op_address[index],
                                      op_time[index], code[3:0], expected_code));
      end
    end
  endtask

  // Sample driver and block tracking
  int unsigned samples_sent = 0;
  longint unsigned last_strobe = 0;
  int unsigned block_samples = 33 * rate_lanes(RATE_20M46);
  int unsigned block_position = 0;
  longint unsigned block_first = 0;
  bit strobe_jitter = 1'b1;
  int unsigned strobe_delay = 3;
  bit trace_updates = 1'b0;

  always @(posedge clk_i) begin
    if (watchdog_limit != 0 && cycle >= watchdog_limit) begin
      $display("TEST FAILED: watchdog expired after %0d cycles, at sample %0d", cycle, samples_sent);
      report_streams();
      $fatal(1, "watchdog");
    end
  end

  // Boundary cycles and first samples of the blocks whose visits have not ended
  longint unsigned boundary_cycle[$];
  longint unsigned boundary_first[$];

  task automatic strobe(int unsigned index);
    int unsigned gap;

    gap = spacing;
    if (strobe_jitter && $urandom_range(15, 0) == 0) begin
      gap += $urandom_range(strobe_delay, 1);
    end
    // Idle cycles are skipped with one delay, which the simulators run far faster than one wait
    // an edge. The task is entered at a falling edge, so the delay ends on one.
    if (cycle + 1 < last_strobe + gap) begin
      #((last_strobe + gap - cycle - 1) * 2 * HalfPeriod);
    end
    while (cycle < last_strobe + gap) begin
      @(negedge clk_i);
    end
    sample_valid_i <= 1'b1;
    sample_i <= samples[index];
    @(posedge clk_i);
    last_strobe = cycle;
    if (block_position == 0) begin
      block_first = index;
    end
    if (block_position == block_samples - 1) begin
      boundary_cycle.push_back(cycle);
      boundary_first.push_back(block_first);
      block_position = 0;
    end else begin
      block_position++;
    end
    samples_sent = index + 1;
    @(negedge clk_i);
    sample_valid_i <= 1'b0;
    sample_i <= SampleW'($urandom);
  endtask

  // A completed RATE write starts a new block at the next strobe
  function automatic void rate_written(int index);
    tokens_t tokens;

    tokens = split(resp_lines[index]);
    if (op_write[index] && op_address[index] == RateRegister && op_strobe[index][0] &&
        number(tokens[4]) == 0) begin
      block_samples = 33 * rate_lanes(trk_rate_e'(op_data[index][1:0]));
      block_position = 0;
    end
  endfunction

  // Transfer monitors
  int unsigned record_index = 0;
  int unsigned interval_index = 0;
  int unsigned update_index = 0;
  int unsigned data_index = 0;
  int unsigned tic_index = 0;
  int unsigned tics_done = 0;
  int unsigned extra[NumKinds];
  bit meas_matched[string];

  // Record cycles by channel, tag and epoch, for the record-to-update time
  longint unsigned record_cycle[string];
  longint unsigned update_time_max = 0;

  // Cycle of every channel's last visit command, and the offsets at which updates land
  longint unsigned visit_cycle[NumChannels];
  bit visit_seen[NumChannels];
  int unsigned offset_hits[FetchToWriteBack];
  int unsigned offset_holds[FetchToWriteBack];

  // Visits of the current block and the cycles each block's visits took
  int unsigned visits_in_block = 0;
  int unsigned blocks_measured = 0;
  longint unsigned visit_time_max = 0;
  int unsigned visit_time_channels = 0;
  int unsigned visit_limit = BlockCycles;
  longint unsigned visit_time_sum = 0;

  function automatic string key(int channel, int tag, longint epoch);
    return $sformatf("%0d.%0d.%0d", channel, tag, epoch);
  endfunction

  function automatic void check_stream(kind_e kind, ref string lines[$], ref int unsigned index,
                                       input values_t got, input int unsigned skip, string context_text);
    checked[kind]++;
    if (index >= lines.size()) begin
      extra[kind]++;
      mismatch(kind, $sformatf("%s %s came after all %0d expected lines (%s)", kind_name(kind),
                               join_values(got), lines.size(), context_text));
      return;
    end
    if (!fields_match(lines[index], got, skip)) begin
      mismatch(kind, $sformatf("%s %0d (%s)\n  expected %s\n  got      %s %s", kind_name(kind), index,
                               context_text, lines[index], kind_name(kind), join_values(got)));
    end
    index++;
  endfunction

  function automatic void take_sums(ref values_t got, input trk_corr_iq_t [NumTaps-1:0] sums);
    for (int tap = 0; tap < NumTaps; tap++) begin
      got.push_back(longint'(sums[tap].i));
      got.push_back(longint'(sums[tap].q));
    end
  endfunction

  function automatic void take_interval_sums(ref values_t got, input trk_int_iq_t [NumTaps-1:0] sums);
    for (int tap = 0; tap < NumTaps; tap++) begin
      got.push_back(longint'(sums[tap].i));
      got.push_back(longint'(sums[tap].q));
    end
  endfunction

  // The monitor is a process rather than a clocked block, because Verilator would otherwise
  // build and free the functions' queues on every edge
  initial begin
    forever begin
      @(posedge clk_i);
      if (released) begin
        if (dut.record_valid === 1'b1 && dut.record_ready === 1'b1) begin
          take_record(dut.record);
        end
        if (dut.interval_valid === 1'b1 && dut.interval_ready === 1'b1) begin
          take_interval(dut.interval);
        end
        if (dut.update_valid === 1'b1 && dut.update_ready === 1'b1) begin
          take_update(dut.update);
        end else if (dut.update_valid === 1'b1) begin
          hold_update(dut.update);
        end
        if (dut.data_valid === 1'b1) begin
          take_data_word(dut.data_word);
        end
        if (dut.meas_valid === 1'b1) begin
          check_meas(int'(dut.meas_channel), dut.meas);
        end
        if (dut.visit_valid === 1'b1 && dut.visit_ready === 1'b1) begin
          take_visit(dut.visit);
        end
        if (dut.block_done_valid === 1'b1) begin
          end_block(dut.block_done);
        end
      end
    end
  end

  function automatic void take_record(trk_record_t record);
    values_t got;

    got.push_back(longint'(record.channel));
    got.push_back(longint'(record.tag));
    got.push_back(longint'(record.epoch));
    take_sums(got, record.sums);
    check_stream(KIND_RECORD, record_lines, record_index, got, 1 << 4,
                 $sformatf("channel %0d epoch %0d at sample %0d", record.channel, record.epoch, samples_sent));
    record_cycle[key(record.channel, record.tag, record.epoch)] = cycle;
  endfunction

  function automatic void take_interval(trk_interval_t interval);
    values_t got;

    got.push_back(longint'(interval.channel));
    got.push_back(longint'(interval.tag));
    got.push_back(longint'(interval.last_epoch));
    got.push_back(longint'(interval.epochs));
    got.push_back(longint'(interval.four_quadrant));
    take_interval_sums(got, interval.sums);
    check_stream(KIND_INTERVAL, interval_lines, interval_index, got, 0,
                 $sformatf("channel %0d last epoch %0d", interval.channel, interval.last_epoch));
  endfunction

  function automatic void take_update(trk_update_t update);
    values_t got;
    string name;
    longint unsigned offset;

    got.push_back(longint'(update.channel));
    got.push_back(longint'(update.tag));
    got.push_back(longint'(update.target_epoch));
    got.push_back(longint'(update.carr_word));
    got.push_back(longint'(update.code_word));
    got.push_back(longint'(update.step));
    got.push_back(longint'(update.loop_state));
    got.push_back(longint'(update.cn0));
    check_stream(KIND_UPDATE, update_lines, update_index, got, 0,
                 $sformatf("channel %0d target epoch %0d", update.channel, update.target_epoch));

    // Record of the interval's last epoch to this update
    name = key(update.channel, update.tag, longint'(32'(update.target_epoch - 2)));
    if (record_cycle.exists(name)) begin
      if (cycle - record_cycle[name] > update_time_max) begin
        update_time_max = cycle - record_cycle[name];
      end
      record_cycle.delete(name);
    end

    // Where the update lands in its channel's fetch-to-write-back window
    if (visit_seen[update.channel]) begin
      offset = cycle - visit_cycle[update.channel];
      if (offset < FetchToWriteBack) begin
        offset_hits[offset]++;
      end
      if (trace_updates) begin
        $display("%0d: update of channel %0d for epoch %0d, %0d cycles after its last visit command",
                 cycle, update.channel, update.target_epoch, offset);
      end
    end
  endfunction

  // Cycles in which an update waits, by offset in its channel's window
  function automatic void hold_update(trk_update_t update);
    longint unsigned offset;

    if (visit_seen[update.channel]) begin
      offset = cycle - visit_cycle[update.channel];
      if (offset < FetchToWriteBack) begin
        offset_holds[offset]++;
      end
    end
  endfunction

  function automatic void take_data_word(trk_data_word_t data_word);
    values_t got;
    tokens_t tokens;

    got.push_back(longint'(data_word.channel));
    got.push_back(longint'(data_word.tag));
    got.push_back(longint'(data_word.epoch));
    got.push_back(longint'(data_word.bits));

    // A word marked uncertain may be missing
    while (data_index < data_lines.size() && !fields_match(data_lines[data_index], got, 0)) begin
      tokens = split(data_lines[data_index]);
      if (tokens[tokens.size()-1] != "uncertain") begin
        break;
      end
      data_index++;
    end
    check_stream(KIND_DATA, data_lines, data_index, got, 0,
                 $sformatf("channel %0d epoch %0d", data_word.channel, data_word.epoch));
  endfunction

  function automatic void take_visit(trk_visit_t visit);
    visit_cycle[visit.channel] = cycle;
    visit_seen[visit.channel] = 1'b1;
    visits_in_block++;
  endfunction

  function automatic void check_meas(int channel, trk_meas_t meas);
    values_t got;
    string name;
    int tic;
    tokens_t tokens;

    tic = tics_done + 1;
    name = $sformatf("%0d.%0d", tic, channel);
    checked[KIND_MEAS]++;
    if (!meas_lines.exists(name)) begin
      extra[KIND_MEAS]++;
      mismatch(KIND_MEAS, $sformatf("measurement of channel %0d in TIC %0d not expected", channel, tic));
      return;
    end
    if (meas_matched.exists(name)) begin
      mismatch(KIND_MEAS, $sformatf("second measurement of channel %0d in TIC %0d", channel, tic));
      return;
    end
    meas_matched[name] = 1'b1;

    // Corr may pass on an entry that ctrl then marks invalid
    tokens = split(meas_lines[name]);
    if (tokens[3] == "0") begin
      if (meas.valid !== 1'b0) begin
        mismatch(KIND_MEAS, $sformatf("valid measurement of channel %0d in TIC %0d, which the model leaves invalid",
                                      channel, tic));
      end
      return;
    end
    got = {};
    got.push_back(longint'(tic));
    got.push_back(longint'(channel));
    got.push_back(longint'(meas.loop_state));
    got.push_back(longint'(meas.cn0));
    got.push_back(longint'(meas.epoch));
    got.push_back(longint'(meas.chip));
    got.push_back(longint'(meas.frac));
    got.push_back(longint'(meas.carr_cycles));
    got.push_back(longint'(meas.carr_phase));
    got.push_back(longint'(meas.carr_word));
    got.push_back(longint'(meas.code_word));
    if (!fields_match(meas_lines[name], got, (1 << 3) | (1 << 4))) begin
      mismatch(KIND_MEAS, $sformatf("TIC %0d channel %0d\n  expected %s\n  got      MEAS %s", tic, channel,
                                    meas_lines[name], join_values(got)));
    end
  endfunction

  function automatic void end_block(trk_block_done_t block_done);
    longint unsigned taken;
    longint unsigned bound;
    tokens_t tokens;
    values_t got;
    string name;

    // Blocks without a block-done transfer are passed over by their first sample
    while (boundary_first.size() > 0 && boundary_first[0] != longint'(block_done.first_sample)) begin
      void'(boundary_first.pop_front());
      void'(boundary_cycle.pop_front());
    end
    if (boundary_first.size() == 0) begin
      mismatch(KIND_VISIT, $sformatf("block done for first sample %0d, which is no completed block",
                                     block_done.first_sample));
    end else begin
      taken = cycle - boundary_cycle[0];
      void'(boundary_first.pop_front());
      void'(boundary_cycle.pop_front());
      bound = longint'(VisitClocksCut) * visits_in_block + VisitOverheadMax;
      checked[KIND_VISIT]++;
      if (visits_in_block > 0) begin
        blocks_measured++;
        visit_time_sum += taken;
        if (taken > visit_time_max) begin
          visit_time_max = taken;
          visit_time_channels = visits_in_block;
        end
        if (taken > bound) begin
          mismatch(KIND_VISIT, $sformatf("block at sample %0d: %0d visits took %0d cycles, bound %0d",
                                         block_done.first_sample, visits_in_block, taken, bound));
        end
        if (taken > visit_limit) begin
          mismatch(KIND_VISIT, $sformatf("block at sample %0d: %0d visits took %0d cycles, limit %0d",
                                         block_done.first_sample, visits_in_block, taken, visit_limit));
        end
      end
    end
    visits_in_block = 0;

    if (block_done.tic) begin
      tics_done++;
      for (int channel = 0; channel < NumChannels; channel++) begin
        name = $sformatf("%0d.%0d", tics_done, channel);
        if (meas_lines.exists(name) && !meas_matched.exists(name)) begin
          tokens = split(meas_lines[name]);
          checked[KIND_MEAS]++;
          if (tokens[3] == "1") begin
            mismatch(KIND_MEAS, $sformatf("no measurement of channel %0d in TIC %0d", channel, tics_done));
          end
        end
      end
      got = {};
      got.push_back(longint'(tics_done));
      got.push_back(longint'(block_done.first_sample));
      check_stream(KIND_TIC, tic_lines, tic_index, got, 0, "block done with the TIC flag");
    end
  endfunction

  // Final register reads
  function automatic int event_bit(string name);
    case (name)
      "START_LATE": return EV_START_LATE;
      "BIT_SYNC": return EV_BIT_SYNC;
      "SEC_SYNC": return EV_SEC_SYNC;
      "PHASE_LOCK": return EV_PHASE_LOCK;
      "LOSS_OF_LOCK": return EV_LOSS_OF_LOCK;
      "RECORD_OVERRUN": return EV_RECORD_OVERRUN;
      "LOOP_OVERRUN": return EV_LOOP_OVERRUN;
      "STOPPED": return EV_STOPPED;
      default: return -1;
    endcase
  endfunction

  task automatic final_reads();
    logic [ApbDataW-1:0] value;
    tokens_t tokens;
    longint expected_count;
    longint expected_sample;
    longint start_time[NumChannels];
    bit started[NumChannels];
    logic [NumEvents-1:0] expected_events[NumChannels];
    bit events_cleared;
    bit irq_cleared;
    int bit_index;

    // TIC count and sample
    expected_count = 0;
    expected_sample = 0;
    if (tic_lines.size() > 0) begin
      tokens = split(tic_lines[tic_lines.size()-1]);
      expected_count = number(tokens[1]);
      expected_sample = number(tokens[2]);
    end
    apb_read(TicCount, value);
    checked[KIND_TIC]++;
    if (longint'(value) != expected_count) begin
      mismatch(KIND_TIC, $sformatf("TIC_COUNT %0d at the end, expected %0d", value, expected_count));
    end
    apb_read(TicSample, value);
    if (longint'(value) != expected_sample) begin
      mismatch(KIND_TIC, $sformatf("TIC_SAMPLE %0d at the end, expected %0d", value, expected_sample));
    end

    // Cycle maxima against the specification's bounds
    apb_read(VisitMax, value);
    $display("VISIT_MAX %0d cycles, testbench %0d cycles (%0d visits) over %0d blocks with visits",
             value[11:0], visit_time_max, visit_time_channels, blocks_measured);
    if (blocks_measured > 0) begin
      $display("visit cycles per block: mean %0d, max %0d of %0d (%0d%%), limit %0d", visit_time_sum /
               blocks_measured, visit_time_max, BlockCycles, visit_time_max * 100 / BlockCycles,
               visit_limit);
    end
    if (value[11:0] > visit_limit) begin
      mismatch(KIND_VISIT, $sformatf("VISIT_MAX %0d above the limit %0d", value[11:0], visit_limit));
    end
    apb_read(UpdateMax, value);
    $display("UPDATE_MAX %0d cycles, testbench %0d cycles from record to update, bound %0d",
             value[19:0], update_time_max, UpdateCyclesMax);
    if (value[19:0] > UpdateCyclesMax || update_time_max > UpdateCyclesMax) begin
      mismatch(KIND_REGISTER, $sformatf("UPDATE_MAX %0d, testbench %0d, above the bound %0d",
                                        value[19:0], update_time_max, UpdateCyclesMax));
    end

    // Interrupt status, unless the case clears it
    irq_cleared = 1'b0;
    events_cleared = 1'b0;
    foreach (op_time[i]) begin
      if (op_write[i] && op_address[i] == IrqStatus) begin
        irq_cleared = 1'b1;
      end
      if (op_write[i] && op_address[i] >= StatusBase && op_address[i] < StatusBase + 16'h2000 &&
          op_address[i][6:0] == EventsOffset[6:0]) begin
        events_cleared = 1'b1;
      end
    end
    if (!irq_cleared) begin
      apb_read(IrqStatus, value);
      checked[KIND_REGISTER]++;
      if (value[IRQ_RECORD_OVERRUN] || value[IRQ_LOOP_OVERRUN] || value[IRQ_DATA_OVERFLOW] ||
          value[IRQ_SAMPLE_OVERRUN]) begin
        mismatch(KIND_REGISTER, $sformatf("IRQ_STATUS 0x%02h at the end shows an overrun or overflow",
                                          value[7:0]));
      end
      if (value[IRQ_TIC] != (tic_lines.size() > 0) || value[IRQ_ERROR] != saw_refusal ||
          value[IRQ_DATA] != (data_index > 0)) begin
        mismatch(KIND_REGISTER, $sformatf("IRQ_STATUS 0x%02h at the end: TIC %0d, ERROR %0d, DATA %0d expected",
                                          value[7:0], tic_lines.size() > 0, saw_refusal, data_index > 0));
      end
    end

    // Events of each channel's last run
    if (events_cleared) begin
      $display("EVENT lines not checked: the case clears CH_EVENTS");
      return;
    end
    foreach (started[c]) begin
      started[c] = 1'b0;
      start_time[c] = 0;
      expected_events[c] = '0;
    end
    foreach (op_time[i]) begin
      tokens = split(resp_lines[i]);
      if (op_write[i] && op_address[i] == ChannelCommand && op_data[i][8] && number(tokens[4]) == 0 &&
          op_data[i][7:0] < NumChannels) begin
        started[op_data[i][7:0]] = 1'b1;
        start_time[op_data[i][7:0]] = op_time[i];
      end
    end
    foreach (event_lines[i]) begin
      tokens = split(event_lines[i]);
      bit_index = event_bit(tokens[2]);
      if (bit_index < 0 || number(tokens[1]) >= NumChannels) begin
        fatal_error($sformatf("unparsed expected line: %s", event_lines[i]));
      end
      if (number(tokens[3]) >= start_time[number(tokens[1])]) begin
        expected_events[number(tokens[1])][bit_index] = 1'b1;
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (!started[c]) begin
        continue;
      end
      apb_read(StatusBase + ApbAddrW'(c * ChannelStride) + EventsOffset, value);
      checked[KIND_EVENT]++;
      if (value[NumEvents-1:0] != expected_events[c]) begin
        mismatch(KIND_EVENT, $sformatf("channel %0d CH_EVENTS 0x%02h at the end, expected 0x%02h", c,
                                       value[NumEvents-1:0], expected_events[c]));
      end
    end
  endtask

  function automatic bit streams_done();
    return record_index >= record_lines.size() && interval_index >= interval_lines.size() &&
        update_index >= update_lines.size() && tic_index >= tic_lines.size() &&
        (data_index >= data_lines.size() || uncertain_rest());
  endfunction

  function automatic bit uncertain_rest();
    tokens_t tokens;

    for (int i = data_index; i < data_lines.size(); i++) begin
      tokens = split(data_lines[i]);
      if (tokens[tokens.size()-1] != "uncertain") begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void report_streams();
    $display("records %0d of %0d, intervals %0d of %0d, updates %0d of %0d, data words %0d of %0d, TICs %0d of %0d",
             record_index, record_lines.size(), interval_index, interval_lines.size(), update_index,
             update_lines.size(), data_index, data_lines.size(), tic_index, tic_lines.size());
  endfunction

  function automatic void report_offsets(bit required);
    string reached = "";
    string missing = "";
    int unsigned count = 0;

    for (int offset = 0; offset < FetchToWriteBack; offset++) begin
      if (offset_hits[offset] > 0) begin
        reached = {reached, $sformatf(" %0d", offset)};
        count++;
      end else if (offset < OffsetsRequired) begin
        missing = {missing, $sformatf(" %0d", offset)};
      end
    end
    $display("update offsets in the fetch-to-write-back window reached (%0d of %0d):%s", count,
             FetchToWriteBack, reached);
    reached = "";
    for (int offset = 0; offset < FetchToWriteBack; offset++) begin
      if (offset_holds[offset] > 0) begin
        reached = {reached, $sformatf(" %0d (%0d)", offset, offset_holds[offset])};
      end
    end
    if (reached.len() > 0) begin
      $display("offsets at which an update waited for update_ready (cycles):%s", reached);
    end
    if (required && missing.len() > 0) begin
      mismatch(KIND_UPDATE, $sformatf("update offsets not reached:%s", missing));
    end
  endfunction

  // Main sequence
  initial begin
    int unsigned next_op;
    longint unsigned drain_start;
    bit offsets_required;
    int unsigned failures;

    if (!$value$plusargs("case=%s", case_dir)) begin
      fatal_error("no +case=<dir>");
    end
    if (!$value$plusargs("visit_limit=%d", visit_limit)) begin
      visit_limit = BlockCycles;
    end
    offsets_required = $test$plusargs("offsets");
    strobe_jitter = !$test$plusargs("steady");
    if ($value$plusargs("strobe_delay=%d", strobe_delay) && strobe_delay == 0) begin
      fatal_error("+strobe_delay must be at least 1");
    end
    trace_updates = $test$plusargs("trace_updates");
    load_samples();
    load_stimulus();
    load_expected();
    if (case_channels != NumChannels || case_lanes != NumLanes) begin
      fatal_error($sformatf("case built for %0d channels and %0d lanes, build has %0d and %0d",
                            case_channels, case_lanes, NumChannels, NumLanes));
    end
    spacing = (case_rate == 0) ? 4 : (case_rate == 1) ? 20 : 40;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = longint'(samples.size()) * (spacing + 2) + longint'(op_time.size()) * 200 + 200_000;
    end
    $display("case %s: %0d samples, %0d operations, %0d records, %0d updates, %0d data words, %0d TICs",
             case_dir, samples.size(), op_time.size(), record_lines.size(), update_lines.size(),
             data_lines.size(), tic_lines.size());

    // Reset, then the first access in the first cycle after rst_ni rises. The reset falls after
    // time 0 so that the asynchronous resets see an edge.
    #1 rst_ni <= 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk_i);
    end
    rst_ni <= 1'b1;

    next_op = 0;
    for (int unsigned index = 0; index < samples.size(); index++) begin
      while (next_op < op_time.size() && op_time[next_op] <= longint'(index)) begin
        replay_op(next_op);
        rate_written(next_op);
        next_op++;
      end
      strobe(index);
    end
    while (next_op < op_time.size()) begin
      replay_op(next_op);
      next_op++;
    end

    // Work in flight after the last sample
    drain_start = cycle;
    while (!streams_done() && cycle < drain_start + DrainCycles) begin
      @(posedge clk_i);
    end
    repeat (QuietCycles) begin
      @(posedge clk_i);
    end
    final_reads();

    // Summary
    report_streams();
    report_offsets(offsets_required);
    if (record_index < record_lines.size()) begin
      mismatch(KIND_RECORD, $sformatf("missing from %0d: %s", record_index, record_lines[record_index]));
    end
    if (interval_index < interval_lines.size()) begin
      mismatch(KIND_INTERVAL, $sformatf("missing from %0d: %s", interval_index,
                                        interval_lines[interval_index]));
    end
    if (update_index < update_lines.size()) begin
      mismatch(KIND_UPDATE, $sformatf("missing from %0d: %s", update_index, update_lines[update_index]));
    end
    if (!streams_done() && data_index < data_lines.size()) begin
      mismatch(KIND_DATA, $sformatf("missing from %0d: %s", data_index, data_lines[data_index]));
    end
    if (tic_index < tic_lines.size()) begin
      mismatch(KIND_TIC, $sformatf("missing from %0d: %s", tic_index, tic_lines[tic_index]));
    end
    failures = 0;
    for (int kind = 0; kind < NumKinds; kind++) begin
      $display("%s checked %0d, mismatches %0d, extra %0d", kind_name(kind_e'(kind)), checked[kind],
               mismatches[kind], extra[kind]);
      failures += mismatches[kind];
    end
    if (failures > 0) begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
