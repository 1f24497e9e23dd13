-f rtl/common/common.f
-f rtl/wipeoff/wipeoff.f
-f formal/fe_bound/wipeoff.f
dv/unit/wipeoff/tb_wipeoff.sv
