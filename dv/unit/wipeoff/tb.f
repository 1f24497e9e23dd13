-f rtl/common/common.f
-f rtl/wipeoff/wipeoff.f
dv/unit/wipeoff/tb_wipeoff.sv
