// Tracking engine top level
//
// Wires the seven units of the tracking engine around one synchronized reset.
// Samples enter the input's two-block buffer, the sequencer visits every
// running channel once a block, codegen and corr correlate the visit, sync and
// loops close the carrier and code loops, and ctrl holds the APB registers.

`include "mrj_assert.svh"

module mrj_trk_top
  import mrj_trk_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                sample_valid_i,
    input  logic [ SampleW-1:0] sample_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);

  // Reset
  logic rst_n;

  mrj_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Settings and time base
  trk_rate_e rate;
  logic [TicPeriodW-1:0] tic_period;
  logic rate_write;
  logic tic_write;
  logic [SampleCountW-1:0] sample_count;
  logic [SampleCountW-1:0] block_count;
  logic [StampW-1:0] cycle;
  trk_profile_t [NumProfiles-1:0] profiles;
  trk_lock_cfg_t lock_cfg;

  // Channel table
  trk_chan_state_e [NumChannels-1:0] chan_state;
  logic [NumChannels-1:0][RunTagW-1:0] tags;
  logic [NumChannels-1:0] start_late;
  logic [NumChannels-1:0] stopped;
  logic start_valid;
  trk_start_t start;
  logic stop_valid;
  logic [ChannelW-1:0] stop_channel;
  logic sample_overrun;
  logic sample_overrun_seen;

  // Starts as the units take them
  trk_chan_start_t chan_start;
  logic codegen_start_valid;
  logic codegen_start_ready;
  logic corr_start_valid;
  logic corr_start_ready;
  logic sync_start_valid;
  logic sync_start_ready;
  logic loops_start_valid;
  logic loops_start_ready;
  logic seek_done_valid;
  trk_seek_done_t seek_done;
  logic seek_busy;

  // Blocks and visits
  trk_block_t block;
  trk_block_open_t block_open;
  logic block_done_valid;
  trk_block_done_t block_done;
  logic visit_valid;
  logic visit_ready;
  logic codegen_visit_ready;
  logic corr_visit_ready;
  trk_visit_t visit;
  trk_lane_read_t lane_read;
  trk_state_access_t access;
  logic word_valid;
  trk_lane_word_t word;
  logic cut;

  // Chip window
  logic code_start;
  logic code_end;
  logic step_valid;
  logic [ChipStepW-1:0] step;
  trk_chip_window_t window;

  // Epoch and interval processing
  logic record_valid;
  logic record_ready;
  trk_record_t record;
  logic interval_valid;
  logic interval_ready;
  trk_interval_t interval;
  logic update_valid;
  logic update_ready;
  trk_update_t update;
  logic update_time_valid;
  logic [StampW-1:0] update_time;

  // Status, data and measurements
  logic corr_status_valid;
  logic corr_status_ready;
  trk_corr_status_t corr_status;
  logic sync_status_valid;
  logic sync_status_ready;
  trk_sync_status_t sync_status;
  logic loop_status_valid;
  logic loop_status_ready;
  trk_loop_status_t loop_status;
  logic data_valid;
  trk_data_word_t data_word;
  logic meas_valid;
  logic [ChannelW-1:0] meas_channel;
  trk_meas_t meas;

  // Code RAM accesses
  logic code_valid;
  logic code_ready;
  trk_code_access_t code_access;
  logic code_rvalid;
  logic [ApbDataW-1:0] code_rdata;
  logic sec_valid;
  logic sec_ready;
  trk_code_access_t sec_access;
  logic sec_rvalid;
  logic [ApbDataW-1:0] sec_rdata;
  logic table_build_valid;
  logic table_build_ready;
  trk_table_build_t table_build;
  trk_table_status_t [ResidueTables-1:0] table_status;

  assign visit_ready = codegen_visit_ready && corr_visit_ready;

  mrj_trk_input u_input (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .rate_i        (rate),
      .tic_period_i  (tic_period),
      .rate_write_i  (rate_write),
      .tic_write_i   (tic_write),
      .read_i        (lane_read),
      .flush_i       (cut),
      .sample_count_o(sample_count),
      .block_count_o (block_count),
      .block_o       (block),
      .block_open_o  (block_open),
      .word_valid_o  (word_valid),
      .word_o        (word)
  );

  mrj_trk_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .rate_i            (rate),
      .block_i           (block),
      .block_open_i      (block_open),
      .start_valid_i     (start_valid),
      .start_i           (start),
      .stop_valid_i      (stop_valid),
      .stop_channel_i    (stop_channel),
      .seek_done_valid_i (seek_done_valid),
      .seek_done_i       (seek_done),
      .flush_i           (cut),
      .visit_ready_i     (visit_ready),
      .visit_valid_o     (visit_valid),
      .visit_o           (visit),
      .read_o            (lane_read),
      .access_o          (access),
      .state_o           (chan_state),
      .tag_o             (tags),
      .start_late_o      (start_late),
      .stopped_o         (stopped),
      .block_done_valid_o(block_done_valid),
      .block_done_o      (block_done),
      .overrun_o         (sample_overrun),
      .overrun_seen_o    (sample_overrun_seen)
  );

  mrj_trk_codegen u_codegen (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tags_i              (tags),
      .state_i             (chan_state),
      .chan_start_valid_i  (codegen_start_valid),
      .chan_start_ready_o  (codegen_start_ready),
      .chan_start_i        (chan_start),
      .seek_done_valid_o   (seek_done_valid),
      .seek_done_o         (seek_done),
      .seek_busy_o         (seek_busy),
      .visit_valid_i       (visit_valid),
      .visit_ready_o       (codegen_visit_ready),
      .visit_i             (visit),
      .access_i            (access),
      .start_i             (code_start),
      .step_valid_i        (step_valid),
      .step_i              (step),
      .end_i               (code_end),
      .window_o            (window),
      .code_valid_i        (code_valid),
      .code_ready_o        (code_ready),
      .code_i              (code_access),
      .code_rvalid_o       (code_rvalid),
      .code_rdata_o        (code_rdata),
      .table_build_valid_i (table_build_valid),
      .table_build_ready_o (table_build_ready),
      .table_build_i       (table_build),
      .table_status_o      (table_status)
  );

  mrj_trk_corr u_corr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .rate_i            (rate),
      .cycle_i           (cycle),
      .tags_i            (tags),
      .chan_start_valid_i(corr_start_valid),
      .chan_start_ready_o(corr_start_ready),
      .chan_start_i      (chan_start),
      .visit_valid_i     (visit_valid),
      .visit_ready_o     (corr_visit_ready),
      .visit_i           (visit),
      .access_i          (access),
      .word_valid_i      (word_valid),
      .word_i            (word),
      .cut_o             (cut),
      .code_start_o      (code_start),
      .code_end_o        (code_end),
      .step_valid_o      (step_valid),
      .step_o            (step),
      .window_i          (window),
      .update_valid_i    (update_valid),
      .update_ready_o    (update_ready),
      .update_i          (update),
      .record_valid_o    (record_valid),
      .record_ready_i    (record_ready),
      .record_o          (record),
      .status_valid_o    (corr_status_valid),
      .status_ready_i    (corr_status_ready),
      .status_o          (corr_status),
      .meas_valid_o      (meas_valid),
      .meas_channel_o    (meas_channel),
      .meas_o            (meas)
  );

  mrj_trk_sync u_sync (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tags_i            (tags),
      .chan_start_valid_i(sync_start_valid),
      .chan_start_ready_o(sync_start_ready),
      .chan_start_i      (chan_start),
      .record_valid_i    (record_valid),
      .record_ready_o    (record_ready),
      .record_i          (record),
      .interval_valid_o  (interval_valid),
      .interval_ready_i  (interval_ready),
      .interval_o        (interval),
      .data_valid_o      (data_valid),
      .data_o            (data_word),
      .status_valid_o    (sync_status_valid),
      .status_ready_i    (sync_status_ready),
      .status_o          (sync_status),
      .code_valid_i      (sec_valid),
      .code_ready_o      (sec_ready),
      .code_i            (sec_access),
      .code_rvalid_o     (sec_rvalid),
      .code_rdata_o      (sec_rdata)
  );

  mrj_trk_loops u_loops (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tags_i             (tags),
      .cycle_i            (cycle),
      .profiles_i         (profiles),
      .lock_cfg_i         (lock_cfg),
      .chan_start_valid_i (loops_start_valid),
      .chan_start_ready_o (loops_start_ready),
      .chan_start_i       (chan_start),
      .interval_valid_i   (interval_valid),
      .interval_ready_o   (interval_ready),
      .interval_i         (interval),
      .update_valid_o     (update_valid),
      .update_ready_i     (update_ready),
      .update_o           (update),
      .status_valid_o     (loop_status_valid),
      .status_ready_i     (loop_status_ready),
      .status_o           (loop_status),
      .update_time_valid_o(update_time_valid),
      .update_time_o      (update_time)
  );

  mrj_trk_ctrl u_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .pready_o             (pready_o),
      .prdata_o             (prdata_o),
      .pslverr_o            (pslverr_o),
      .irq_o                (irq_o),
      .rate_o               (rate),
      .tic_period_o         (tic_period),
      .rate_write_o         (rate_write),
      .tic_write_o          (tic_write),
      .sample_count_i       (sample_count),
      .block_count_i        (block_count),
      .block_i              (block),
      .cycle_o              (cycle),
      .profiles_o           (profiles),
      .lock_cfg_o           (lock_cfg),
      .start_valid_o        (start_valid),
      .start_o              (start),
      .stop_valid_o         (stop_valid),
      .stop_channel_o       (stop_channel),
      .state_i              (chan_state),
      .tags_i               (tags),
      .start_late_i         (start_late),
      .stopped_i            (stopped),
      .block_done_valid_i   (block_done_valid),
      .block_done_i         (block_done),
      .sample_overrun_i     (sample_overrun),
      .chan_start_o         (chan_start),
      .codegen_start_valid_o(codegen_start_valid),
      .codegen_start_ready_i(codegen_start_ready),
      .corr_start_valid_o   (corr_start_valid),
      .corr_start_ready_i   (corr_start_ready),
      .sync_start_valid_o   (sync_start_valid),
      .sync_start_ready_i   (sync_start_ready),
      .loops_start_valid_o  (loops_start_valid),
      .loops_start_ready_i  (loops_start_ready),
      .seek_busy_i          (seek_busy),
      .corr_status_valid_i  (corr_status_valid),
      .corr_status_ready_o  (corr_status_ready),
      .corr_status_i        (corr_status),
      .sync_status_valid_i  (sync_status_valid),
      .sync_status_ready_o  (sync_status_ready),
      .sync_status_i        (sync_status),
      .loop_status_valid_i  (loop_status_valid),
      .loop_status_ready_o  (loop_status_ready),
      .loop_status_i        (loop_status),
      .data_valid_i         (data_valid),
      .data_i               (data_word),
      .meas_valid_i         (meas_valid),
      .meas_channel_i       (meas_channel),
      .meas_i               (meas),
      .update_time_valid_i  (update_time_valid),
      .update_time_i        (update_time),
      .code_valid_o         (code_valid),
      .code_ready_i         (code_ready),
      .code_o               (code_access),
      .code_rvalid_i        (code_rvalid),
      .code_rdata_i         (code_rdata),
      .sec_valid_o          (sec_valid),
      .sec_ready_i          (sec_ready),
      .sec_o                (sec_access),
      .sec_rvalid_i         (sec_rvalid),
      .sec_rdata_i          (sec_rdata),
      .table_build_valid_o  (table_build_valid),
      .table_build_ready_i  (table_build_ready),
      .table_build_o        (table_build),
      .table_status_i       (table_status)
  );

  // The sticky overrun flag only feeds the assertion below; ctrl keeps its own.
  // Strobes closer than R cycles can reach the overrun, so builds for such
  // tests leave the check out.
`ifndef MRJ_TRK_FAST_STROBES
  `MRJ_ASSERT(NoSampleOverrun, !sample_overrun)
`endif
  `MRJ_ASSERT_KNOWN(IrqKnown, irq_o)
  `MRJ_ASSERT_KNOWN(ReadyKnown, pready_o)
  `MRJ_ASSERT(ReadyLowInReset, !rst_n |-> !pready_o)

  logic unused_overrun_seen;
  assign unused_overrun_seen = sample_overrun_seen;

endmodule
