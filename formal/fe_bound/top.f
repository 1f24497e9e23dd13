-f formal/fe_bound/capture.f
-f formal/fe_bound/wipeoff.f
-f formal/fe_bound/codegen.f
-f formal/fe_bound/corr.f
formal/fe_bound/mrj_fe_replay_checks.sv
formal/fe_bound/mrj_fe_bind_top.sv
