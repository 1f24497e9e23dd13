[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_pkg.sv mrj_trk_loops_cordic.sv mrj_trk_loops_div.sv mrj_trk_loops_log.sv mrj_trk_loops_program.sv mrj_trk_loops_close.sv mrj_trk_loops_core.sv mrj_trk_loops.sv mrj_trk_interval_checks.sv mrj_trk_interval_watch.sv mrj_trk_interval_bind.sv mrj_formal_trk_loops.sv --top mrj_formal_trk_loops
# Every output of the arithmetic core becomes a free value
select -set cuts t:* a:src=*mrj_trk_loops_core.sv* %i t:* a:src=*mrj_trk_loops_cordic.sv* %i %u t:* a:src=*mrj_trk_loops_div.sv* %i %u t:* a:src=*mrj_trk_loops_log.sv* %i %u t:* a:src=*mrj_trk_loops_program.sv* %i %u t:* a:src=*mrj_trk_loops_close.sv* %i %u
cutpoint @cuts
prep -top mrj_formal_trk_loops

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/trk/mrj_trk_pkg.sv
rtl/trk/loops/mrj_trk_loops_cordic.sv
rtl/trk/loops/mrj_trk_loops_div.sv
rtl/trk/loops/mrj_trk_loops_log.sv
rtl/trk/loops/mrj_trk_loops_program.sv
rtl/trk/loops/mrj_trk_loops_close.sv
rtl/trk/loops/mrj_trk_loops_core.sv
rtl/trk/loops/mrj_trk_loops.sv
formal/trk_interval/mrj_trk_interval_checks.sv
formal/trk_interval/mrj_trk_interval_watch.sv
formal/trk_interval/mrj_trk_interval_bind.sv
formal/trk_interval/mrj_formal_trk_loops.sv
