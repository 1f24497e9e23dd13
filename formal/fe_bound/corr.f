+incdir+formal
formal/fe_bound/mrj_fe_corr_checks.sv
formal/fe_bound/mrj_fe_bind_corr.sv
