+incdir+formal
formal/trk_interval/mrj_trk_interval_checks.sv
formal/trk_interval/mrj_trk_interval_watch.sv
formal/trk_interval/mrj_trk_interval_bind.sv
