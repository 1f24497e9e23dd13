-f rtl/common/common.f
-f rtl/corr/corr.f
-f formal/fe_bound/corr.f
-f formal/be_bound/reader.f
dv/unit/corr/tb_corr.sv
