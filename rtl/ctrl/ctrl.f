rtl/ctrl/mrj_ctrl_fifo.sv
rtl/ctrl/mrj_ctrl_regs.sv
rtl/ctrl/mrj_ctrl_queue.sv
rtl/ctrl/mrj_ctrl_seq.sv
rtl/ctrl/mrj_ctrl.sv
