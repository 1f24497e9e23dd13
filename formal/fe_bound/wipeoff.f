+incdir+formal
formal/fe_bound/mrj_fe_wipeoff_checks.sv
formal/fe_bound/mrj_fe_bind_wipeoff.sv
