[tasks]
reader kind_t rd_kind
reader_total total_t rd_total
reader_cover cover_t rd_cover
noncoh kind_t nc_kind
fft fft_t ff_kind

[options]
timeout 600
kind_t: mode prove
kind_t: depth 12
fft_t: mode prove
fft_t: depth 2
total_t: mode prove
total_t: depth 4
cover_t: mode cover
cover_t: depth 28

[engines]
kind_t: smtbmc yices
fft_t: smtbmc yices
total_t: smtbmc yices
cover_t: smtbmc yices

[script]
rd_cover: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_corr_reader.sv mrj_be_reader_check.sv mrj_formal_be_reader.sv --top mrj_formal_be_reader
rd_kind: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BE_HELP -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_corr_reader.sv mrj_be_reader_check.sv mrj_formal_be_reader.sv --top mrj_formal_be_reader
rd_total: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BE_TOTAL -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_be_reader_check.sv mrj_formal_be_total.sv --top mrj_formal_be_total
nc_kind: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BE_HELP -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_noncoh_pkg.sv mrj_noncoh_power.sv mrj_noncoh_peaks.sv mrj_noncoh_window.sv mrj_noncoh_div.sv mrj_noncoh_decide.sv mrj_noncoh.sv mrj_be_noncoh_check.sv mrj_formal_be_noncoh.sv --top mrj_formal_be_noncoh
ff_kind: read_slang -D FORMAL -D SYNTHESIS -D MRJ_BE_HELP -D MRJ_BE_FFT_SIZE=FFT_16 -D MRJ_BRANCHES=8 -D MRJ_MAX_SEGS=4 -D MRJ_CAP_SAMPLES=4096 mrj_pkg.sv mrj_fft_twiddle.sv mrj_fft_stage.sv mrj_fft.sv mrj_be_fft_check.sv mrj_formal_be_fft.sv --top mrj_formal_be_fft
rd_cover: prep -top mrj_formal_be_reader
rd_kind: prep -top mrj_formal_be_reader
rd_total: prep -top mrj_formal_be_total
nc_kind: prep -top mrj_formal_be_noncoh
ff_kind: prep -top mrj_formal_be_fft
ff_kind: flatten
ff_kind: select -set cuts t:$mul a:src=*mrj_fft_stage.sv* %i
ff_kind: cutpoint @cuts
ff_kind: opt_clean
# Cell values, squares and RAM words of noncoh become free values, which keeps
# its control exact and only widens the data
nc_kind: flatten
nc_kind: select -set cuts t:$mul a:src=*mrj_noncoh_power.sv* %i u_noncoh.s5_value_q u_noncoh.s5_own_q u_noncoh.u_ram.*mem_q u_noncoh.u_edge.*mem_q
nc_kind: cutpoint @cuts
nc_kind: opt_clean

[files]
formal/mrj_formal.svh
formal/be_bound/mrj_be_check.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/corr/mrj_corr_reader.sv
formal/be_bound/mrj_be_reader_check.sv
formal/be_bound/mrj_formal_be_reader.sv
formal/be_bound/mrj_formal_be_total.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/noncoh/mrj_noncoh_pkg.sv
rtl/noncoh/mrj_noncoh_power.sv
rtl/noncoh/mrj_noncoh_peaks.sv
rtl/noncoh/mrj_noncoh_window.sv
rtl/noncoh/mrj_noncoh_div.sv
rtl/noncoh/mrj_noncoh_decide.sv
rtl/noncoh/mrj_noncoh.sv
formal/be_bound/mrj_be_noncoh_check.sv
formal/be_bound/mrj_formal_be_noncoh.sv
rtl/fft/mrj_fft_twiddle.sv
rtl/fft/mrj_fft_stage.sv
rtl/fft/mrj_fft.sv
formal/be_bound/mrj_be_fft_check.sv
formal/be_bound/mrj_formal_be_fft.sv
