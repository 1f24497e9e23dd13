[tasks]
prove

[options]
timeout 600
prove: mode prove
prove: depth 4

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_codegen_residue.sv mrj_formal_residue.sv --top mrj_formal_residue
prep -top mrj_formal_residue

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/codegen/mrj_codegen_residue.sv
formal/residue/mrj_formal_residue.sv
