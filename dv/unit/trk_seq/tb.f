-f rtl/common/common.f
-f rtl/trk/trk_pkg.f
-f rtl/trk/input/trk_input.f
-f rtl/trk/seq/trk_seq.f
dv/unit/trk_seq/tb_trk_seq.sv
