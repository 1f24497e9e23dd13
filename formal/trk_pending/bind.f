+incdir+formal
formal/trk_pending/mrj_trk_pending_checks.sv
formal/trk_pending/mrj_trk_pending_watch.sv
formal/trk_pending/mrj_trk_pending_bind.sv
