-f rtl/common/common.f
-f rtl/trk/trk_pkg.f
-f rtl/trk/loops/trk_loops.f
dv/unit/trk_loops/tb_trk_loops.sv
