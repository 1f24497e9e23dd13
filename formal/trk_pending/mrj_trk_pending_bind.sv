// Pending-entry checks on every corr instance

bind mrj_trk_corr mrj_trk_pending_watch #(
    .EntryW(CarrW + CodeWordW + $bits(trk_step_e) + $bits(trk_loop_state_e) + Cn0W)
) u_pending_watch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tags_i(tags_i),
    .start_valid_i(chan_start_valid_i),
    .start_ready_i(chan_start_ready_o),
    .start_i(chan_start_i),
    .update_valid_i(update_valid_i),
    .update_ready_i(update_ready_o),
    .update_i(update_i),
    .update_entry_i({
      update_i.carr_word, update_i.code_word, update_i.step, update_i.loop_state, update_i.cn0
    }),
    .access_i(access_i),
    .fetch_slot_i(fetch_slot_q),
    .load_i(load_q),
    .load_slot_i(load_slot_q),
    .clock_slot_i(clock_slot),
    .cut_i(lane_cut),
    .seen_channel_i(seen_q.channel),
    .seen_valid_i(seen_q.valid),
    .lane_words_i({lane_update.carr_word, lane_update.code_word}),
    .seen_rest_i({seen_q.step, seen_q.loop_state, seen_q.cn0}),
    .pend_write_i(pend_req && !access_i.fetch),
    .pend_channel_i(pend_addr)
);
