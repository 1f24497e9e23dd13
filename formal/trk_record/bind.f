+incdir+formal
formal/trk_record/mrj_trk_record_checks.sv
formal/trk_record/mrj_trk_record_watch.sv
formal/trk_record/mrj_trk_record_bind.sv
