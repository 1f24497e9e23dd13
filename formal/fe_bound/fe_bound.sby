[tasks]
replay induct_t replay_t
replay_cover cover_t replay_t
codegen_lfsr induct_t codegen_t lfsr_t
codegen_cover cover_t codegen_t all_t
residue induct_t residue_t
residue_cover cover_t residue_t

[options]
timeout 600
induct_t: mode prove
residue: depth 4
replay: depth 6
codegen_lfsr: depth 12
codegen_cover: depth 45
cover_t: mode cover
replay_cover: depth 44
residue_cover: depth 10

[engines]
induct_t: smtbmc bitwuzla
cover_t: smtbmc yices

[script]
replay_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_capture.sv mrj_wipeoff.sv mrj_fe_capture_checks.sv mrj_fe_wipeoff_checks.sv mrj_fe_replay_checks.sv mrj_formal_fe_replay.sv --top mrj_formal_fe_replay
replay_t: prep -top mrj_formal_fe_replay
all_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_codegen_lfsr.sv mrj_codegen_mod.sv mrj_codegen_stream.sv mrj_codegen_residue.sv mrj_codegen_memcode.sv mrj_codegen_line.sv mrj_codegen_window.sv mrj_codegen.sv mrj_fe_codegen_checks.sv mrj_formal_fe_codegen.sv --top mrj_formal_fe_codegen
lfsr_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_codegen_lfsr.sv mrj_codegen_mod.sv mrj_codegen_stream.sv mrj_codegen_residue.sv mrj_codegen_memcode.sv mrj_codegen_line.sv mrj_codegen_window.sv mrj_codegen.sv mrj_fe_codegen_checks.sv mrj_formal_fe_codegen.sv --top mrj_formal_fe_codegen -G Sources=1 -G MaxProofCode=16383
codegen_t: prep -top mrj_formal_fe_codegen
residue_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_codegen_residue.sv mrj_fe_residue_checks.sv mrj_formal_fe_residue.sv --top mrj_formal_fe_residue
residue_t: prep -top mrj_formal_fe_residue

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/capture/mrj_capture.sv
rtl/wipeoff/mrj_wipeoff.sv
rtl/codegen/mrj_codegen_lfsr.sv
rtl/codegen/mrj_codegen_mod.sv
rtl/codegen/mrj_codegen_stream.sv
rtl/codegen/mrj_codegen_residue.sv
rtl/codegen/mrj_codegen_memcode.sv
rtl/codegen/mrj_codegen_line.sv
rtl/codegen/mrj_codegen_window.sv
rtl/codegen/mrj_codegen.sv
formal/fe_bound/mrj_fe_capture_checks.sv
formal/fe_bound/mrj_fe_wipeoff_checks.sv
formal/fe_bound/mrj_fe_replay_checks.sv
formal/fe_bound/mrj_fe_codegen_checks.sv
formal/fe_bound/mrj_fe_residue_checks.sv
formal/fe_bound/mrj_formal_fe_replay.sv
formal/fe_bound/mrj_formal_fe_codegen.sv
formal/fe_bound/mrj_formal_fe_residue.sv
