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
  localparam logic [ApbAddrW-1:0] IrqEnable = 16'h0018;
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

  bit trace_updates = 1'b0;
  bit overload = 1'b0;
  longint unsigned last_transfer = 0;
  longint unsigned visit_gap_max = 0;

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
      // Control characters by value, since not every simulator reads the escapes
      if (line[i] == " " || line[i] == 8'd9 || line[i] == 8'd10 || line[i] == 8'd13) begin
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
  int op_idle[$];
  string resp_lines[$];
  string record_lines[$];
  string interval_lines[$];
  string update_lines[$];
  string data_lines[$];
  string event_lines[$];
  string tic_lines[$];
  string meas_lines[string];
  longint reset_time[$];
  longint fast_first[$];
  longint fast_count[$];
  logic [ApbAddrW-1:0] race_address[$];
  logic [ApbDataW-1:0] race_value[$];
  logic [ApbDataW-1:0] race_mask[$];
  bit race_writes[$];
  int unsigned reset_record_end[$];
  int unsigned reset_interval_end[$];
  int unsigned reset_update_end[$];
  int unsigned reset_data_end[$];
  int unsigned reset_tic_end[$];
  bit irq_given = 1'b0;
  logic [7:0] irq_value;
  logic [7:0] irq_mask;
  bit events_off = 1'b0;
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
      end else if (tokens[0] == "RACE" && tokens.size() == 4) begin
        race_address.push_back(ApbAddrW'(number(tokens[1])));
        race_value.push_back(ApbDataW'(number(tokens[2])));
        race_mask.push_back(ApbDataW'(number(tokens[3])));
        race_writes.push_back(1'b0);
      end else if (tokens[0] == "RACEW" && tokens.size() == 2) begin
        race_address.push_back(ApbAddrW'(number(tokens[1])));
        race_value.push_back('0);
        race_mask.push_back('0);
        race_writes.push_back(1'b1);
      end else if (tokens[0] == "FAST" && tokens.size() == 3) begin
        fast_first.push_back(number(tokens[1]));
        fast_count.push_back(number(tokens[2]));
      end else if (tokens[0] == "RESET" && tokens.size() == 2) begin
        reset_time.push_back(number(tokens[1]));
      end else if (tokens[0] == "RATE" && tokens.size() == 2) begin
        case_rate = int'(number(tokens[1]));
      end else if (tokens[0] == "W" && (tokens.size() == 5 || tokens.size() == 6)) begin
        op_time.push_back(number(tokens[1]));
        op_write.push_back(1'b1);
        op_address.push_back(ApbAddrW'(number(tokens[2])));
        op_data.push_back(ApbDataW'(number(tokens[3])));
        op_strobe.push_back(4'(number(tokens[4])));
        op_idle.push_back((tokens.size() == 6) ? int'(number(tokens[5])) : -1);
      end else if (tokens[0] == "R" && (tokens.size() == 3 || tokens.size() == 4)) begin
        op_time.push_back(number(tokens[1]));
        op_write.push_back(1'b0);
        op_address.push_back(ApbAddrW'(number(tokens[2])));
        op_data.push_back('0);
        op_strobe.push_back(4'h0);
        op_idle.push_back((tokens.size() == 4) ? int'(number(tokens[3])) : -1);
      end else begin
        fatal_error($sformatf("unparsed stimulus line: %s", text));
      end
    end
    $fclose(handle);
  endtask

  // Measurement lines by reset phase, TIC and channel
  function automatic string meas_key(int unsigned phase, longint tic, longint channel);
    return $sformatf("%0d.%0d.%0d", phase, tic, channel);
  endfunction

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
        "MEAS": meas_lines[meas_key(reset_record_end.size(), number(tokens[1]), number(tokens[2]))] = text;
        "RESET": begin
          reset_record_end.push_back(record_lines.size());
          reset_interval_end.push_back(interval_lines.size());
          reset_update_end.push_back(update_lines.size());
          reset_data_end.push_back(data_lines.size());
          reset_tic_end.push_back(tic_lines.size());
        end
        "IRQ": begin
          irq_given = 1'b1;
          irq_value = 8'(number(tokens[1]));
          irq_mask = 8'(number(tokens[2]));
        end
        "NOEVENTS": events_off = 1'b1;
        default: fatal_error($sformatf("unparsed expected line: %s", text));
      endcase
    end
    $fclose(handle);
    if (reset_record_end.size() != reset_time.size()) begin
      fatal_error($sformatf("%0d resets but %0d RESET lines", reset_time.size(), reset_record_end.size()));
    end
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

  // APB driver. With access_now set, or now given, the setup phase starts at the current falling
  // edge. With idle given, it starts that many cycles after the access before it completed, so
  // 0 is back to back. The replay (owner 1) and the racing accesses (owner 2) share the bus.
  bit access_now = 1'b0;
  int unsigned bus_owner = 0;
  int unsigned last_waited = 0;
  longint unsigned access_end = 0;

  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] address,
                            input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                            output logic [ApbDataW-1:0] read_data, output logic error,
                            input bit now = 1'b0, input int unsigned owner = 1, input int idle = -1);
    int unsigned waited;

    if (access_now && !now) begin
      access_now = 1'b0;
    end else if (!now && idle > 0) begin
      repeat (idle) begin
        @(negedge clk_i);
      end
    end else if (!now && idle == 0) begin
      // Back to back, the setup waits one time unit after the edge, because Verilator can lose it
      // to the idle values that the access before wrote at the same edge
      #1;
    end else if (!now) begin
      repeat ($urandom_range(2, 0)) begin
        @(negedge clk_i);
      end
      @(negedge clk_i);
    end
    while (bus_owner != 0 && bus_owner != owner) begin
      @(negedge clk_i);
    end
    bus_owner = owner;

    // A strobe, a reset or a racing access in between would move the setup phase
    if (idle >= 0 && cycle != access_end + longint'(idle)) begin
      fatal_error($sformatf("access to 0x%04h cannot start %0d idle cycles after the access before it",
                            address, idle));
    end

    // Setup phase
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
    last_waited = waited;

    @(negedge clk_i);
    access_end = cycle;
    psel_i <= 1'b0;
    penable_i <= 1'b0;
    pwrite_i <= 1'($urandom);
    paddr_i <= ApbAddrW'($urandom);
    pwdata_i <= $urandom;
    pstrb_i <= 4'($urandom);
    bus_owner = 0;
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data);
    logic error;

    apb_access(1'b0, address, '0, 4'h0, data, error);
    if (error !== 1'b0) begin
      mismatch(KIND_REGISTER, $sformatf("read of 0x%04h refused", address));
    end
  endtask

  // An expected read value is a number, "x", "value/mask" for the masked bits only, or
  // "first|second" for a value that is one of two
  function automatic bit read_matches(string token, logic [ApbDataW-1:0] data);
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] == "/") begin
        return (data & ApbDataW'(number(token.substr(i + 1, token.len() - 1)))) ===
            ApbDataW'(number(token.substr(0, i - 1)));
      end
      if (token[i] == "|") begin
        return read_matches(token.substr(0, i - 1), data) ||
            read_matches(token.substr(i + 1, token.len() - 1), data);
      end
    end
    return is_any(token) || data === ApbDataW'(number(token));
  endfunction

  // Run tags as the accepted starts set them, and the items of an earlier run seen after a restart
  logic [1:0] run_tag[NumChannels];
  int unsigned started_runs[NumChannels];
  int unsigned stale_items[NumKinds];

  function automatic void note_stale(kind_e kind, int channel, logic [1:0] tag);
    if (started_runs[channel] > 1 && tag != run_tag[channel]) begin
      stale_items[kind]++;
    end
  endfunction

  // Replays operation index and checks it against its RESP line
  bit saw_refusal = 1'b0;

  task automatic replay_op(int index);
    logic [ApbDataW-1:0] read_data;
    logic [ApbDataW-1:0] code;
    logic error;
    tokens_t tokens;
    int unsigned expected_code;

    apb_access(op_write[index], op_address[index], op_data[index], op_strobe[index], read_data, error, 1'b0, 1,
               op_idle[index]);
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
    if (op_write[index] && op_address[index] == ChannelCommand && op_data[index][8] && expected_code == 0 &&
        op_data[index][7:0] < NumChannels) begin
      run_tag[op_data[index][7:0]]++;
      started_runs[op_data[index][7:0]]++;
      if (trace_updates && started_runs[op_data[index][7:0]] > 1) begin
        $display("%0d: restart of channel %0d with tag %0d", cycle, op_data[index][7:0],
                 run_tag[op_data[index][7:0]]);
      end
    end
    if (!op_write[index] && !read_matches(tokens[5], read_data)) begin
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
  longint unsigned sample_base = 0;
  int unsigned resets_done = 0;
  int unsigned strobe_delay = 3;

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

  // Stretches of samples strobed in every other cycle, closer than the rate allows (FAST lines)
  function automatic bit fast_samples(longint index);
    foreach (fast_first[i]) begin
      if (index >= fast_first[i] && index < fast_first[i] + fast_count[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic strobe(int unsigned index);
    int unsigned gap;

    gap = spacing;
    if (strobe_jitter && $urandom_range(15, 0) == 0) begin
      gap += $urandom_range(strobe_delay, 1);
    end
    if (fast_samples(index)) begin
      gap = 2;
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
    count_strobe(index);
    @(negedge clk_i);
    sample_valid_i <= 1'b0;
    sample_i <= SampleW'($urandom);
  endtask

  function automatic void count_strobe(int unsigned index);
    last_strobe = cycle;
    if (block_position == 0) begin
      block_first = index - sample_base;
    end
    if (block_position == block_samples - 1) begin
      boundary_cycle.push_back(cycle);
      boundary_first.push_back(block_first);
      block_position = 0;
    end else begin
      block_position++;
    end
    samples_sent = index + 1;
  endfunction

  // A completed RATE write starts a new block at the next strobe
  function automatic void rate_written(int index);
    tokens_t tokens;

    tokens = split(resp_lines[index]);
    if (op_write[index] && op_address[index] == RateRegister && op_strobe[index][0] &&
        number(tokens[4]) == 0) begin
      block_samples = 33 * rate_lanes(trk_rate_e'(op_data[index][1:0]));
      block_position = 0;
      spacing = (op_data[index][1:0] == 2'd0) ? 4 : (op_data[index][1:0] == 2'd1) ? 20 : 40;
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
  int unsigned skipped[NumKinds];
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

  function automatic bit line_uncertain(string line);
    tokens_t tokens;

    tokens = split(line);
    return tokens.size() > 0 && tokens[tokens.size()-1] == "uncertain";
  endfunction

  function automatic bit uncertain_from(ref string lines[$], input int unsigned index);
    for (int i = index; i < lines.size(); i++) begin
      if (!line_uncertain(lines[i])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A line marked uncertain may be missing, so lines that do not match are passed over while
  // they are uncertain
  function automatic void check_stream(kind_e kind, ref string lines[$], ref int unsigned index,
                                       input values_t got, input int unsigned skip, string context_text);
    checked[kind]++;
    while (index < lines.size() && line_uncertain(lines[index]) && !fields_match(lines[index], got, skip)) begin
      skipped[kind]++;
      index++;
    end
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
        if ((dut.record_valid && dut.record_ready) === 1'b1 || (dut.interval_valid && dut.interval_ready) === 1'b1 ||
            (dut.update_valid && dut.update_ready) === 1'b1) begin
          last_transfer = cycle;
        end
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
    note_stale(KIND_RECORD, int'(record.channel), record.tag);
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
    note_stale(KIND_INTERVAL, int'(interval.channel), interval.tag);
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
    note_stale(KIND_UPDATE, int'(update.channel), update.tag);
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

    check_stream(KIND_DATA, data_lines, data_index, got, 0,
                 $sformatf("channel %0d epoch %0d", data_word.channel, data_word.epoch));
  endfunction

  longint unsigned last_visit_command = 0;

  function automatic void take_visit(trk_visit_t visit);
    if (visits_in_block > 0 && cycle - last_visit_command > visit_gap_max) begin
      visit_gap_max = cycle - last_visit_command;
    end
    last_visit_command = cycle;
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
    name = meas_key(resets_done, tic, channel);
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
        // The bound needs the block before to have ended in time, which strobes closer than the
        // rate do not leave
        if (taken > bound && !fast_samples(longint'(block_done.first_sample) + sample_base) &&
            !fast_samples(longint'(block_done.first_sample) + sample_base - block_samples)) begin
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
        name = meas_key(resets_done, tics_done, channel);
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
    logic [ApbDataW-1:0] enables;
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
    if (irq_given) begin
      apb_read(IrqStatus, value);
      checked[KIND_REGISTER]++;
      if ((value[7:0] & irq_mask) != irq_value) begin
        mismatch(KIND_REGISTER, $sformatf("IRQ_STATUS 0x%02h at the end, expected 0x%02h under mask 0x%02h",
                                          value[7:0], irq_value, irq_mask));
      end
    end else if (!irq_cleared) begin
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

    // The interrupt line against the status and enables, with nothing left to change them
    apb_read(IrqStatus, value);
    apb_read(IrqEnable, enables);
    @(posedge clk_i);
    checked[KIND_REGISTER]++;
    if (irq_o !== |(value[7:0] & enables[7:0])) begin
      mismatch(KIND_REGISTER, $sformatf("irq_o %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", irq_o,
                                        value[7:0], enables[7:0]));
    end

    // Events of each channel's last run
    if (events_cleared || events_off) begin
      $display("EVENT lines not checked: the case clears CH_EVENTS or turns the check off");
      return;
    end
    foreach (started[c]) begin
      started[c] = 1'b0;
      start_time[c] = 0;
      expected_events[c] = '0;
    end
    foreach (op_time[i]) begin
      tokens = split(resp_lines[i]);
      if (reset_time.size() > 0 && op_time[i] <= reset_time[reset_time.size()-1]) begin
        continue;
      end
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
    return uncertain_from(record_lines, record_index) && uncertain_from(interval_lines, interval_index) &&
        uncertain_from(update_lines, update_index) && tic_index >= tic_lines.size() &&
        uncertain_from(data_lines, data_index);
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

  // Accesses racing the visits (+race). After a visit command the racer starts an access with its
  // setup phase a chosen number of cycles later, stepping through RaceSpan offsets for each of the
  // four RAM windows in turn. Reads are checked under their mask, and a RACEW word is written with
  // random data and read back at its next turn.
  localparam int unsigned RaceSpan = VisitLead + 2 * VisitClocksCut + WriteBackDelay;
  localparam int unsigned RaceWindows = 4;
  int unsigned race_hits[RaceWindows][RaceSpan];
  int unsigned race_waits_max[RaceWindows];
  int unsigned race_count = 0;
  bit race_enabled = 1'b0;

  function automatic int unsigned race_window(logic [ApbAddrW-1:0] address);
    if (address < 16'h4000) begin
      return 0;
    end
    if (address < 16'h8000) begin
      return address[6:0] < 7'h20 ? 1 : 2;
    end
    return 3;
  endfunction

  initial begin
    int unsigned turn[RaceWindows];
    logic [ApbDataW-1:0] written[$];
    bit pending_read[$];
    int unsigned window;
    int unsigned offset;
    int entry;
    logic [ApbDataW-1:0] data;
    logic error;

    foreach (turn[w]) begin
      turn[w] = 0;
    end
    #2;
    race_enabled = $test$plusargs("race") && race_address.size() > 0;
    foreach (race_address[i]) begin
      written.push_back('0);
      pending_read.push_back(1'b0);
    end
    while (race_enabled) begin
      @(posedge clk_i);
      if (!(released && rst_ni === 1'b1 && dut.visit_valid === 1'b1 && dut.visit_ready === 1'b1 &&
            bus_owner == 0)) begin
        continue;
      end

      // Entry of this window at its turn
      window = race_count % RaceWindows;
      offset = (race_count / RaceWindows) % RaceSpan;
      entry = -1;
      for (int step = 0; step < race_address.size() && entry < 0; step++) begin
        int candidate;
        candidate = (turn[window] + step) % race_address.size();
        if (race_window(race_address[candidate]) == window) begin
          entry = candidate;
          turn[window] = candidate + 1;
        end
      end
      if (entry < 0) begin
        race_count++;
        continue;
      end

      repeat (offset + 1) begin
        @(negedge clk_i);
      end
      if (bus_owner != 0 || !released) begin
        continue;
      end
      if (race_writes[entry] && !pending_read[entry]) begin
        written[entry] = $urandom;
        apb_access(1'b1, race_address[entry], written[entry], 4'hF, data, error, 1'b1, 2);
        pending_read[entry] = 1'b1;
      end else begin
        apb_access(1'b0, race_address[entry], '0, 4'h0, data, error, 1'b1, 2);
        if (race_writes[entry]) begin
          pending_read[entry] = 1'b0;
          if (data !== written[entry]) begin
            mismatch(KIND_RESP, $sformatf("racing read of 0x%04h at offset %0d: 0x%08h, written 0x%08h",
                                          race_address[entry], offset, data, written[entry]));
          end
        end else if ((data & race_mask[entry]) !== race_value[entry]) begin
          mismatch(KIND_RESP, $sformatf("racing read of 0x%04h at offset %0d: 0x%08h, expected 0x%08h under 0x%08h",
                                        race_address[entry], offset, data, race_value[entry], race_mask[entry]));
        end
      end
      checked[KIND_RESP]++;
      if (error !== 1'b0) begin
        mismatch(KIND_RESP, $sformatf("racing access to 0x%04h at offset %0d refused", race_address[entry], offset));
      end
      race_hits[window][offset]++;
      if (last_waited > race_waits_max[window]) begin
        race_waits_max[window] = last_waited;
      end
      race_count++;
    end
  end

  function automatic void report_race();
    string missing;
    string names[RaceWindows] = '{"configuration", "status", "measurement", "code"};

    $display("visit commands within a block at most %0d cycles apart", visit_gap_max);
    if (!race_enabled) begin
      return;
    end
    if (visit_gap_max > VisitClocksCut) begin
      mismatch(KIND_VISIT, $sformatf("visit commands %0d cycles apart while accesses raced them", visit_gap_max));
    end
    for (int w = 0; w < RaceWindows; w++) begin
      missing = "";
      for (int offset = 0; offset < RaceSpan; offset++) begin
        if (race_hits[w][offset] == 0) begin
          missing = {missing, $sformatf(" %0d", offset)};
        end
      end
      $display("racing accesses to the %s window: at most %0d wait states, offsets not reached:%s", names[w],
               race_waits_max[w], missing.len() > 0 ? missing : " none");
      if (missing.len() > 0) begin
        mismatch(KIND_RESP, $sformatf("racing %s accesses missed offsets%s", names[w], missing));
      end
    end
  endfunction

  // Lines of the run before a reset that have not come by the reset. Only uncertain ones may stay
  // missing.
  function automatic void end_phase(kind_e kind, ref string lines[$], ref int unsigned index,
                                    input int unsigned last);
    while (index < last) begin
      if (line_uncertain(lines[index])) begin
        skipped[kind]++;
      end else begin
        mismatch(kind, $sformatf("missing before the reset from %0d: %s", index, lines[index]));
      end
      index++;
    end
  endfunction

  // Reset in mid-run. Strobes come in every cycle while the internal reset is asserted, and the
  // engine must ignore them. The access of operation first_op (if any) starts in the cycle
  // rst_ni rises, and the strobe of sample index comes in the first cycle after the release.
  task automatic reset_engine(int unsigned reset_index, int unsigned index, int first_op);
    @(negedge clk_i);
    while (bus_owner != 0) begin
      @(negedge clk_i);
    end
    bus_owner = 1;
    rst_ni <= 1'b0;
    sample_valid_i <= 1'b1;
    sample_i <= SampleW'($urandom);
    end_phase(KIND_RECORD, record_lines, record_index, reset_record_end[reset_index]);
    end_phase(KIND_INTERVAL, interval_lines, interval_index, reset_interval_end[reset_index]);
    end_phase(KIND_UPDATE, update_lines, update_index, reset_update_end[reset_index]);
    end_phase(KIND_DATA, data_lines, data_index, reset_data_end[reset_index]);
    end_phase(KIND_TIC, tic_lines, tic_index, reset_tic_end[reset_index]);
    repeat (ResetCycles) begin
      @(negedge clk_i);
      sample_i <= SampleW'($urandom);
    end

    // Engine state that the reset returns to its reset values
    block_samples = 33 * rate_lanes(RATE_20M46);
    block_position = 0;
    sample_base = index;
    resets_done++;
    boundary_cycle.delete();
    boundary_first.delete();
    visits_in_block = 0;
    tics_done = 0;
    meas_matched.delete();
    saw_refusal = 1'b0;
    foreach (visit_seen[c]) begin
      visit_seen[c] = 1'b0;
      run_tag[c] = '0;
      started_runs[c] = 0;
    end

    rst_ni <= 1'b1;
    fork
      begin
        if (first_op >= 0) begin
          access_now = 1'b1;
          replay_op(first_op);
        end else begin
          bus_owner = 0;
        end
      end
      begin
        do begin
          @(negedge clk_i);
          if (!released) begin
            sample_i <= SampleW'($urandom);
          end
        end while (!released);
        sample_i <= samples[index];
        @(posedge clk_i);
        count_strobe(index);
        @(negedge clk_i);
        sample_valid_i <= 1'b0;
      end
    join
  endtask

  // Main sequence
  initial begin
    foreach (run_tag[c]) begin
      run_tag[c] = '0;
      started_runs[c] = 0;
    end
  end

  initial begin
    int unsigned next_op;
    int unsigned next_reset;
    int unsigned slowest;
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
    overload = $test$plusargs("overload");
    load_samples();
    load_stimulus();
    load_expected();
    if (case_channels != NumChannels || case_lanes != NumLanes) begin
      fatal_error($sformatf("case built for %0d channels and %0d lanes, build has %0d and %0d",
                            case_channels, case_lanes, NumChannels, NumLanes));
    end
    spacing = (case_rate == 0) ? 4 : (case_rate == 1) ? 20 : 40;
    // The slowest rate that the case writes sets the watchdog
    slowest = spacing;
    foreach (op_time[i]) begin
      if (op_write[i] && op_address[i] == RateRegister && op_data[i][1:0] == 2'd2) begin
        slowest = 40;
      end else if (op_write[i] && op_address[i] == RateRegister && op_data[i][1:0] == 2'd1 && slowest < 20) begin
        slowest = 20;
      end
    end
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = longint'(samples.size()) * (slowest + 2) + longint'(op_time.size()) * 200 + 200_000;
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
    next_reset = 0;
    for (int unsigned index = 0; index < samples.size(); index++) begin
      while (next_op < op_time.size() && op_time[next_op] <= longint'(index)) begin
        replay_op(next_op);
        rate_written(next_op);
        next_op++;
      end
      if (next_reset < reset_time.size() && reset_time[next_reset] == longint'(index)) begin
        if (next_op < op_time.size() && op_time[next_op] == longint'(index) + 1) begin
          reset_engine(next_reset, index, next_op);
          rate_written(next_op);
          next_op++;
        end else begin
          reset_engine(next_reset, index, -1);
        end
        next_reset++;
        continue;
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

    // An overloaded case has only uncertain lines left, so it waits for the transfers to stop
    while (overload && cycle < last_transfer + QuietCycles && cycle < drain_start + 10 * DrainCycles) begin
      @(posedge clk_i);
    end
    repeat (QuietCycles) begin
      @(posedge clk_i);
    end
    final_reads();

    // Summary
    report_streams();
    report_offsets(offsets_required);
    report_race();
    $display("items of an earlier run after their channel's restart: records %0d, intervals %0d, updates %0d",
             stale_items[KIND_RECORD], stale_items[KIND_INTERVAL], stale_items[KIND_UPDATE]);
    if (!uncertain_from(record_lines, record_index)) begin
      mismatch(KIND_RECORD, $sformatf("missing from %0d: %s", record_index, record_lines[record_index]));
    end
    if (!uncertain_from(interval_lines, interval_index)) begin
      mismatch(KIND_INTERVAL, $sformatf("missing from %0d: %s", interval_index,
                                        interval_lines[interval_index]));
    end
    if (!uncertain_from(update_lines, update_index)) begin
      mismatch(KIND_UPDATE, $sformatf("missing from %0d: %s", update_index, update_lines[update_index]));
    end
    if (!uncertain_from(data_lines, data_index)) begin
      mismatch(KIND_DATA, $sformatf("missing from %0d: %s", data_index, data_lines[data_index]));
    end
    if (tic_index < tic_lines.size()) begin
      mismatch(KIND_TIC, $sformatf("missing from %0d: %s", tic_index, tic_lines[tic_index]));
    end
    failures = 0;
    for (int kind = 0; kind < NumKinds; kind++) begin
      $display("%s checked %0d, mismatches %0d, extra %0d, uncertain and missing %0d",
               kind_name(kind_e'(kind)), checked[kind], mismatches[kind], extra[kind], skipped[kind]);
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
