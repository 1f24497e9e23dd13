# Bounded check of the job and abort bounds, not part of make formal: near
# step 40 each step takes about 9 s, so the 400 steps the job needs take hours
[tasks]
bmc

[options]
timeout 600
bmc: mode bmc
bmc: depth 400

[engines]
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_rst_sync.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_capture.sv mrj_wipeoff.sv mrj_codegen_lfsr.sv mrj_codegen_mod.sv mrj_codegen_stream.sv mrj_codegen_residue.sv mrj_codegen_memcode.sv mrj_codegen_line.sv mrj_codegen_window.sv mrj_codegen.sv mrj_corr_branch.sv mrj_corr_array.sv mrj_corr_requant.sv mrj_corr_dump.sv mrj_corr_banks.sv mrj_corr_reader.sv mrj_corr.sv mrj_fft_twiddle.sv mrj_fft_stage.sv mrj_fft.sv mrj_noncoh_pkg.sv mrj_noncoh_power.sv mrj_noncoh_peaks.sv mrj_noncoh_window.sv mrj_noncoh_div.sv mrj_noncoh_decide.sv mrj_noncoh.sv mrj_ctrl_fifo.sv mrj_ctrl_regs.sv mrj_ctrl_queue.sv mrj_ctrl_seq.sv mrj_ctrl.sv mrj_top.sv mrj_formal_top.sv --top mrj_formal_top
prep -top mrj_formal_top
flatten
# Multiplier products and data RAM reads become free values, which keeps the
# control exact and only widens the data
select -set cuts t:$mul a:src=*mrj_fft_stage.sv* %i t:$mul a:src=*mrj_noncoh_power.sv* %i t:$mul a:src=*mrj_wipeoff.sv* %i u_top.u_capture.*mem_q u_top.u_codegen.*mem_q u_top.u_corr.*mem_q u_top.u_noncoh.u_ram.*mem_q u_top.u_noncoh.u_edge.*mem_q
cutpoint @cuts
opt_clean

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_rst_sync.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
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
rtl/corr/mrj_corr_branch.sv
rtl/corr/mrj_corr_array.sv
rtl/corr/mrj_corr_requant.sv
rtl/corr/mrj_corr_dump.sv
rtl/corr/mrj_corr_banks.sv
rtl/corr/mrj_corr_reader.sv
rtl/corr/mrj_corr.sv
rtl/fft/mrj_fft_twiddle.sv
rtl/fft/mrj_fft_stage.sv
rtl/fft/mrj_fft.sv
rtl/noncoh/mrj_noncoh_pkg.sv
rtl/noncoh/mrj_noncoh_power.sv
rtl/noncoh/mrj_noncoh_peaks.sv
rtl/noncoh/mrj_noncoh_window.sv
rtl/noncoh/mrj_noncoh_div.sv
rtl/noncoh/mrj_noncoh_decide.sv
rtl/noncoh/mrj_noncoh.sv
rtl/ctrl/mrj_ctrl_fifo.sv
rtl/ctrl/mrj_ctrl_regs.sv
rtl/ctrl/mrj_ctrl_queue.sv
rtl/ctrl/mrj_ctrl_seq.sv
rtl/ctrl/mrj_ctrl.sv
rtl/top/mrj_top.sv
formal/top_bound/mrj_formal_top.sv
