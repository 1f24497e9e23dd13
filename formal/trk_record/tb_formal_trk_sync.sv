// Random records, restarts and backpressure on sync, checked by the record checks

module tb_formal_trk_sync;
  import mrj_trk_pkg::*;

  localparam int unsigned Cycles = 40_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // Stimulus
  logic [NumChannels-1:0][RunTagW-1:0] tags;
  logic start_valid;
  logic start_ready;
  trk_chan_start_t start;
  logic record_valid;
  logic record_ready;
  trk_record_t record;
  logic interval_valid;
  logic interval_ready;
  trk_interval_t interval;
  logic data_valid;
  trk_data_word_t data;
  logic status_valid;
  logic status_ready;
  trk_sync_status_t status;
  logic code_ready;
  logic code_rvalid;
  logic [ApbDataW-1:0] code_rdata;

  mrj_trk_sync dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tags_i            (tags),
      .chan_start_valid_i(start_valid),
      .chan_start_ready_o(start_ready),
      .chan_start_i      (start),
      .record_valid_i    (record_valid),
      .record_ready_o    (record_ready),
      .record_i          (record),
      .interval_valid_o  (interval_valid),
      .interval_ready_i  (interval_ready),
      .interval_o        (interval),
      .data_valid_o      (data_valid),
      .data_o            (data),
      .status_valid_o    (status_valid),
      .status_ready_i    (status_ready),
      .status_o          (status),
      .code_valid_i      (1'b0),
      .code_ready_o      (code_ready),
      .code_i            ('0),
      .code_rvalid_o     (code_rvalid),
      .code_rdata_o      (code_rdata)
  );

  // Channels start with short bit and interval settings and no secondary code
  logic [NumChannels-1:0] started;
  logic [NumChannels-1:0] fresh;
  logic [NumChannels-1:0][EpochW-1:0] epochs;
  int unsigned drops = 0;
  int unsigned stale = 0;
  int unsigned restarts = 0;
  int unsigned intervals = 0;

  task automatic new_start(int channel);
    start = '0;
    start.channel = ChannelW'(channel);
    start.tag = tags[channel] + 1'b1;
    start.cfg.component = trk_component_e'($urandom_range(0, 1));
    start.cfg.bit_len = BitLenW'($urandom_range(1, 4));
    start.cfg.coh_epochs = EpochsW'($urandom_range(1, 2));
    start.cfg.bit_count = HistW'($urandom_range(1, 3));
    start.cfg.bit_margin = HistW'($urandom_range(0, 1));
  endtask

  task automatic new_record();
    int channel;

    channel = $urandom_range(0, NumChannels - 1);
    while (!started[channel]) begin
      channel = (channel + 1) % NumChannels;
    end
    record = '0;
    record.channel = ChannelW'(channel);
    record.tag = tags[channel];
    if (fresh[channel] && $urandom_range(0, 1) == 0) begin
      record.tag = tags[channel] - 1'b1;
      stale++;
    end else begin
      fresh[channel] = 1'b0;
    end
    epochs[channel] = epochs[channel] + EpochW'($urandom_range(1, 3) == 1 ? 2 : 1);
    record.epoch = epochs[channel];
    for (int tap = 0; tap < NumTaps; tap++) begin
      record.sums[tap].i = CorrW'($urandom);
      record.sums[tap].q = CorrW'($urandom);
    end
  endtask

  logic start_taken = 1'b0;
  logic record_taken = 1'b0;

  always @(posedge clk_i) begin
    start_taken  <= start_valid && start_ready;
    record_taken <= record_valid && record_ready;
    if (rst_ni) begin
      if (start_valid && start_ready) begin
        tags[start.channel] <= start.tag;
        started[start.channel] <= 1'b1;
        fresh[start.channel] <= 1'b1;
        if (started[start.channel]) begin
          restarts++;
        end
      end
      if (record_valid && record_ready && dut.pending_q[record.channel]) begin
        drops++;
      end
      if (interval_valid && interval_ready) begin
        intervals++;
      end
    end
  end

  // Offers are held until taken
  always @(negedge clk_i) begin
    interval_ready = $urandom_range(0, 3) != 0;
    status_ready   = $urandom_range(0, 3) != 0;
    if (rst_ni) begin
      if (start_taken) begin
        start_valid = 1'b0;
      end
      if (record_taken) begin
        record_valid = 1'b0;
      end
      if (!start_valid && $urandom_range(0, 150) == 0) begin
        new_start($urandom_range(0, NumChannels - 1));
        start_valid = 1'b1;
      end
      if (!record_valid && started != '0 && $urandom_range(0, 9) == 0) begin
        new_record();
        record_valid = 1'b1;
      end
    end
  end

  initial begin
    tags = '0;
    started = '0;
    fresh = '0;
    epochs = '0;
    start_valid = 1'b0;
    record_valid = 1'b0;
    start = '0;
    record = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (Cycles) @(posedge clk_i);
    $display("%0d intervals, %0d dropped records, %0d stale records, %0d restarts", intervals,
             drops, stale, restarts);
    if (drops == 0 || stale == 0 || restarts == 0 || intervals == 0) begin
      $display("TEST FAILED: a case was not reached");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
