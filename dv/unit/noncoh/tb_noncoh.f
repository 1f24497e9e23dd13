-f rtl/common/common.f
-f rtl/noncoh/noncoh.f
dv/unit/noncoh/tb_noncoh.sv
