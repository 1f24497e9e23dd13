+incdir+formal
formal/fe_bound/mrj_fe_codegen_checks.sv
formal/fe_bound/mrj_fe_residue_checks.sv
formal/fe_bound/mrj_fe_bind_codegen.sv
