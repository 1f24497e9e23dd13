[tasks]
order
stale
drop
cover

[options]
timeout 600
order: mode prove
order: depth 6
stale: mode prove
stale: depth 8
drop: mode prove
drop: depth 8
cover: mode cover
cover: depth 40

[engines]
order: smtbmc yices
stale: smtbmc yices
drop: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D FORMAL -D MRJ_FORMAL_ORDER -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_pkg.sv mrj_trk_ram_wide.sv mrj_trk_sync_mod.sv mrj_trk_sync_queue.sv mrj_trk_sync_seccode.sv mrj_trk_sync_match.sv mrj_trk_sync.sv mrj_trk_record_checks.sv mrj_trk_record_watch.sv mrj_trk_record_bind.sv mrj_formal_trk_sync.sv --top mrj_formal_trk_sync
stale: read_slang -D FORMAL -D MRJ_FORMAL_STALE -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_pkg.sv mrj_trk_ram_wide.sv mrj_trk_sync_mod.sv mrj_trk_sync_queue.sv mrj_trk_sync_seccode.sv mrj_trk_sync_match.sv mrj_trk_sync.sv mrj_trk_record_checks.sv mrj_trk_record_watch.sv mrj_trk_record_bind.sv mrj_formal_trk_sync.sv --top mrj_formal_trk_sync
drop: read_slang -D FORMAL -D MRJ_FORMAL_DROP -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_pkg.sv mrj_trk_ram_wide.sv mrj_trk_sync_mod.sv mrj_trk_sync_queue.sv mrj_trk_sync_seccode.sv mrj_trk_sync_match.sv mrj_trk_sync.sv mrj_trk_record_checks.sv mrj_trk_record_watch.sv mrj_trk_record_bind.sv mrj_formal_trk_sync.sv --top mrj_formal_trk_sync
cover: read_slang -D FORMAL -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_pkg.sv mrj_trk_ram_wide.sv mrj_trk_sync_mod.sv mrj_trk_sync_queue.sv mrj_trk_sync_seccode.sv mrj_trk_sync_match.sv mrj_trk_sync.sv mrj_trk_record_checks.sv mrj_trk_record_watch.sv mrj_trk_record_bind.sv mrj_formal_trk_sync.sv --top mrj_formal_trk_sync
# The matcher, the secondary-code RAM and the serial remainder take no part in
# the record order, so their outputs become free values
select -set cuts t:* a:src=*mrj_trk_sync_match.sv* %i t:* a:src=*mrj_trk_sync_seccode.sv* %i %u t:* a:src=*mrj_trk_sync_mod.sv* %i %u
cutpoint @cuts
# The order of records does not depend on the channel's sync state, which the
# order proof leaves free
order: cutpoint w:u_sync.work_d
prep -top mrj_formal_trk_sync

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/trk/mrj_trk_pkg.sv
rtl/trk/mrj_trk_ram_wide.sv
rtl/trk/sync/mrj_trk_sync_mod.sv
rtl/trk/sync/mrj_trk_sync_queue.sv
rtl/trk/sync/mrj_trk_sync_seccode.sv
rtl/trk/sync/mrj_trk_sync_match.sv
rtl/trk/sync/mrj_trk_sync.sv
formal/trk_record/mrj_trk_record_checks.sv
formal/trk_record/mrj_trk_record_watch.sv
formal/trk_record/mrj_trk_record_bind.sv
formal/trk_record/mrj_formal_trk_sync.sv
