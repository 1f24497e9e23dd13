[tasks]
order order_t
order_cover cover_t order_t
bound bound_t
bound_cover cover_t bound_t

[options]
timeout 600
# Not decided in 600 s either, so the known task stops early to spare the CI run
bound: timeout 120
order: mode prove
order: depth 4
bound: mode prove
cover_t: mode cover
order_cover: depth 75
bound_cover: depth 55

[engines]
order: smtbmc yices
bound: abc pdr
cover_t: smtbmc yices

[script]
order_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_trk_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_seq.sv mrj_trk_visit_checks.sv mrj_formal_trk_seq.sv --top mrj_formal_trk_seq -G Spaced=0
bound_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_trk_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_seq.sv mrj_trk_visit_checks.sv mrj_formal_trk_seq.sv --top mrj_formal_trk_seq
# Where a start sample lies against a block is free, so every decision of
# start, late start and wait is open to the proof. The 32-bit sample counts
# then take no part in it.
cutpoint w:u_seq.distance w:u_seq.next_distance w:u_seq.boundary_distance
prep -top mrj_formal_trk_seq

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/trk/mrj_trk_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/trk/seq/mrj_trk_seq.sv
formal/trk_visit/mrj_trk_visit_checks.sv
formal/trk_visit/mrj_formal_trk_seq.sv
