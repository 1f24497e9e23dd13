+incdir+rtl/common
rtl/trk/input/mrj_trk_input.sv
