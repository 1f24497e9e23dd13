[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_noncoh_pkg.sv mrj_noncoh_power.sv mrj_noncoh_peaks.sv mrj_noncoh_window.sv mrj_noncoh_div.sv mrj_noncoh_decide.sv mrj_noncoh.sv mrj_formal_noncoh.sv --top mrj_formal_noncoh
prep -top mrj_formal_noncoh

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/noncoh/mrj_noncoh_pkg.sv
rtl/noncoh/mrj_noncoh_power.sv
rtl/noncoh/mrj_noncoh_peaks.sv
rtl/noncoh/mrj_noncoh_window.sv
rtl/noncoh/mrj_noncoh_div.sv
rtl/noncoh/mrj_noncoh_decide.sv
rtl/noncoh/mrj_noncoh.sv
formal/noncoh_rmw/mrj_formal_noncoh.sv
