+incdir+rtl/common
rtl/trk/ctrl/mrj_trk_ctrl_fifo.sv
rtl/trk/ctrl/mrj_trk_ctrl_status.sv
rtl/trk/ctrl/mrj_trk_ctrl_meas.sv
rtl/trk/ctrl/mrj_trk_ctrl_start.sv
rtl/trk/ctrl/mrj_trk_ctrl_slots.sv
rtl/trk/ctrl/mrj_trk_ctrl_counters.sv
rtl/trk/ctrl/mrj_trk_ctrl.sv
