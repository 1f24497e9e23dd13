[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_corr_branch.sv mrj_corr_array.sv mrj_corr_requant.sv mrj_corr_dump.sv mrj_corr_banks.sv mrj_corr_reader.sv mrj_corr.sv mrj_fe_corr_checks.sv mrj_formal_corr.sv --top mrj_formal_corr
prep -top mrj_formal_corr

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/corr/mrj_corr_branch.sv
rtl/corr/mrj_corr_array.sv
rtl/corr/mrj_corr_requant.sv
rtl/corr/mrj_corr_dump.sv
rtl/corr/mrj_corr_banks.sv
rtl/corr/mrj_corr_reader.sv
rtl/corr/mrj_corr.sv
formal/fe_bound/mrj_fe_corr_checks.sv
formal/corr_once/mrj_formal_corr.sv
