rtl/trk/mrj_trk_pkg.sv
