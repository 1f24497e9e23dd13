+incdir+formal
formal/trk_visit/mrj_trk_visit_checks.sv
formal/trk_visit/mrj_trk_visit_bind.sv
