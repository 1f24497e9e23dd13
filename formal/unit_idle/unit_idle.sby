[tasks]
fft prove_t fft_t
fft_cover cover_t fft_t
wipeoff prove_t wipeoff_t
wipeoff_cover cover_t wipeoff_t
capture prove_t capture_t
capture_cover cover_t capture_t
codegen prove_t codegen_t
codegen_cover cover_t codegen_t

[options]
timeout 600
prove_t: mode prove
cover_t: mode cover
cover_t: depth 40

[engines]
prove_t: abc pdr
cover_t: smtbmc yices

[script]
fft_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_fft_twiddle.sv mrj_fft_stage.sv mrj_fft.sv mrj_formal_fft_idle.sv --top mrj_formal_fft_idle
fft_t: prep -top mrj_formal_fft_idle
wipeoff_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_wipeoff.sv mrj_formal_wipeoff_idle.sv --top mrj_formal_wipeoff_idle
wipeoff_t: prep -top mrj_formal_wipeoff_idle
capture_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_capture.sv mrj_formal_capture_idle.sv --top mrj_formal_capture_idle
capture_t: prep -top mrj_formal_capture_idle
codegen_t: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_codegen_lfsr.sv mrj_codegen_mod.sv mrj_codegen_stream.sv mrj_codegen_residue.sv mrj_codegen_memcode.sv mrj_codegen_line.sv mrj_codegen_window.sv mrj_codegen.sv mrj_formal_codegen_idle.sv --top mrj_formal_codegen_idle
codegen_t: prep -top mrj_formal_codegen_idle

[files]
formal/mrj_formal.svh
formal/unit_idle/mrj_formal_flush.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/fft/mrj_fft_twiddle.sv
rtl/fft/mrj_fft_stage.sv
rtl/fft/mrj_fft.sv
rtl/wipeoff/mrj_wipeoff.sv
rtl/capture/mrj_capture.sv
rtl/codegen/mrj_codegen_lfsr.sv
rtl/codegen/mrj_codegen_mod.sv
rtl/codegen/mrj_codegen_stream.sv
rtl/codegen/mrj_codegen_residue.sv
rtl/codegen/mrj_codegen_memcode.sv
rtl/codegen/mrj_codegen_line.sv
rtl/codegen/mrj_codegen_window.sv
rtl/codegen/mrj_codegen.sv
formal/unit_idle/mrj_formal_fft_idle.sv
formal/unit_idle/mrj_formal_wipeoff_idle.sv
formal/unit_idle/mrj_formal_capture_idle.sv
formal/unit_idle/mrj_formal_codegen_idle.sv
