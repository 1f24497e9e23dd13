[tasks]
ctrl_load prove_t ctrl_t load_t
ctrl_start prove_t ctrl_t start_t
ctrl_cover cover_t ctrl_t load_t short_t
seq prove_t seq_t
seq_count prove_t count_t
seq_phase phase_t
seq_held held_t
seq_cover cover_t seq_t long_t
fields fields_t induct_t
fields_cover cover_t fields_t reach_t

[options]
timeout 600
prove_t: mode prove
phase_t: mode prove
phase_t: depth 4
held_t: mode prove
held_t: depth 6
induct_t: mode prove
induct_t: depth 4
cover_t: mode cover
short_t: depth 30
long_t: depth 40
reach_t: depth 40

[engines]
prove_t: abc pdr
phase_t: smtbmc bitwuzla
held_t: smtbmc yices
induct_t: smtbmc yices
short_t: smtbmc yices
long_t: smtbmc bitwuzla
reach_t: smtbmc yices

[script]
load_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ctrl_fifo.sv mrj_ctrl_regs.sv mrj_ctrl_queue.sv mrj_ctrl_seq.sv mrj_ctrl.sv mrj_formal_ctrl.sv --top mrj_formal_ctrl
start_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 -G Starts=1 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ctrl_fifo.sv mrj_ctrl_regs.sv mrj_ctrl_queue.sv mrj_ctrl_seq.sv mrj_ctrl.sv mrj_formal_ctrl.sv --top mrj_formal_ctrl
ctrl_t: prep -top mrj_formal_ctrl
# Staged fields, queue RAM data and the outcome of the push checks become free
# values, which keeps every control path and drops the data the properties do
# not depend on
ctrl_t: cutpoint u_ctrl.u_regs.stage_q u_ctrl.u_queue.u_ram.g_flops.rdata_q
ctrl_t: cutpoint u_ctrl.u_queue.field_bad u_ctrl.u_queue.word_bad
ctrl_t: opt_clean
seq_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ctrl_fifo.sv mrj_ctrl_seq.sv mrj_formal_seq.sv --top mrj_formal_seq
seq_t: prep -top mrj_formal_seq
count_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 -G Part=1 mrj_pkg.sv mrj_ctrl_fifo.sv mrj_ctrl_seq.sv mrj_formal_seq.sv --top mrj_formal_seq
count_t: prep -top mrj_formal_seq
phase_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 -G Part=2 mrj_pkg.sv mrj_ctrl_fifo.sv mrj_ctrl_seq.sv mrj_formal_seq.sv --top mrj_formal_seq
phase_t: prep -top mrj_formal_seq
held_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 -G Part=3 mrj_pkg.sv mrj_ctrl_fifo.sv mrj_ctrl_seq.sv mrj_formal_seq.sv --top mrj_formal_seq
held_t: prep -top mrj_formal_seq
fields_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ctrl_fifo.sv mrj_ctrl_regs.sv mrj_ctrl_queue.sv mrj_ctrl_seq.sv mrj_ctrl.sv mrj_formal_fields.sv --top mrj_formal_fields
fields_t: prep -top mrj_formal_fields
# The harness models the RAM's read register for the watched entry, and the
# code-word check may accept or refuse any push
fields_t: cutpoint w:u_ctrl.u_queue.u_ram.g_flops.rdata_q w:u_ctrl.u_queue.word_bad
fields_t: opt_clean

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/ctrl/mrj_ctrl_fifo.sv
rtl/ctrl/mrj_ctrl_regs.sv
rtl/ctrl/mrj_ctrl_queue.sv
rtl/ctrl/mrj_ctrl_seq.sv
rtl/ctrl/mrj_ctrl.sv
formal/ctrl_bound/mrj_formal_ctrl.sv
formal/ctrl_bound/mrj_formal_seq.sv
formal/ctrl_bound/mrj_formal_fields.sv
