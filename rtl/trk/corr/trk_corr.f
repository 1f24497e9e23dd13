+incdir+rtl/common
rtl/trk/corr/mrj_trk_corr_nco.sv
rtl/trk/corr/mrj_trk_corr_align.sv
rtl/trk/corr/mrj_trk_corr_lane.sv
rtl/trk/corr/mrj_trk_corr_tree.sv
rtl/trk/corr/mrj_trk_corr_lanes.sv
rtl/trk/corr/mrj_trk_corr.sv
