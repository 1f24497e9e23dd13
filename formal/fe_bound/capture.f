+incdir+formal
formal/fe_bound/mrj_fe_capture_checks.sv
formal/fe_bound/mrj_fe_bind_capture.sv
