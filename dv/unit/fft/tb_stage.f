-f rtl/common/common.f
-f rtl/fft/fft.f
dv/unit/fft/tb_mrj_fft_stage.sv
