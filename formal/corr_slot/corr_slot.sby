[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_corr_branch.sv mrj_corr_array.sv mrj_corr_requant.sv mrj_corr_dump.sv mrj_corr_banks.sv mrj_corr_reader.sv mrj_corr.sv mrj_formal_corr_slot.sv --top mrj_formal_corr_slot
# Every reader output becomes a free value. The cut comes before prep, because
# its optimization shares equal cells between the reader and the rest. The
# banks and the branch array then drive nothing and are removed.
select -set cuts t:* a:src=*mrj_corr_reader.sv* %i
cutpoint @cuts
prep -top mrj_formal_corr_slot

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
formal/corr_slot/mrj_formal_corr_slot.sv
