+incdir+rtl/common
rtl/trk/sync/mrj_trk_sync_mod.sv
rtl/trk/sync/mrj_trk_sync_queue.sv
rtl/trk/sync/mrj_trk_sync_seccode.sv
rtl/trk/sync/mrj_trk_sync_match.sv
rtl/trk/sync/mrj_trk_sync.sv
