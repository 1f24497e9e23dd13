+incdir+rtl/common
rtl/trk/top/mrj_trk_top.sv
