rtl/fft/mrj_fft_twiddle.sv
rtl/fft/mrj_fft_stage.sv
rtl/fft/mrj_fft.sv
