rtl/trk/mrj_trk_pkg.sv
rtl/trk/mrj_trk_ram_wide.sv
