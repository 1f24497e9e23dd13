-f rtl/common/common.f
-f rtl/codegen/codegen.f
-f formal/fe_bound/codegen.f
dv/unit/codegen/tb_mrj_codegen.sv
