-f rtl/common/common.f
-f rtl/trk/trk_pkg.f
-f rtl/trk/codegen/trk_codegen.f
dv/unit/trk_codegen/tb_trk_codegen_seek.sv
