-f rtl/common/common.f
-f rtl/corr/corr.f
dv/unit/corr/tb_corr.sv
