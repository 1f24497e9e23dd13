+define+MRJ_FREE_NEIGHBOURS
formal/ctrl_bound/mrj_ctrl_seq_bound.sv
