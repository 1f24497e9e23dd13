+incdir+rtl/common
rtl/trk/loops/mrj_trk_loops_cordic.sv
rtl/trk/loops/mrj_trk_loops_div.sv
rtl/trk/loops/mrj_trk_loops_log.sv
rtl/trk/loops/mrj_trk_loops_program.sv
rtl/trk/loops/mrj_trk_loops_close.sv
rtl/trk/loops/mrj_trk_loops_core.sv
rtl/trk/loops/mrj_trk_loops.sv
