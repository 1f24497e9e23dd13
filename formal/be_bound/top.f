-f formal/be_bound/reader.f
formal/be_bound/mrj_be_fft_check.sv
formal/be_bound/mrj_be_noncoh_check.sv
formal/be_bound/mrj_be_bind_top.sv
