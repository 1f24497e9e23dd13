[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ctrl_fifo.sv mrj_ctrl_seq.sv mrj_formal_abort.sv --top mrj_formal_abort
prep -top mrj_formal_abort

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/ctrl/mrj_ctrl_fifo.sv
rtl/ctrl/mrj_ctrl_seq.sv
formal/ctrl_abort/mrj_formal_abort.sv
