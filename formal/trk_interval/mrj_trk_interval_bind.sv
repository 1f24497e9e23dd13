// Interval tag checks on every loops instance

bind mrj_trk_loops mrj_trk_interval_watch u_interval_watch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_valid_i   (chan_start_valid_i),
    .start_ready_i   (chan_start_ready_o),
    .start_i         (chan_start_i),
    .interval_valid_i(interval_valid_i),
    .interval_ready_i(interval_ready_o),
    .interval_i      (interval_i),
    .core_start_i    (core_start),
    .write_back_i    (write_back),
    .write_channel_i (ram_channel)
);
