-f rtl/common/common.f
-f rtl/trk/trk_pkg.f
-f rtl/trk/corr/trk_corr.f
dv/unit/trk_corr/tb_trk_corr_lanes.sv
