rtl/noncoh/mrj_noncoh_pkg.sv
rtl/noncoh/mrj_noncoh_power.sv
rtl/noncoh/mrj_noncoh_peaks.sv
rtl/noncoh/mrj_noncoh_window.sv
rtl/noncoh/mrj_noncoh_div.sv
rtl/noncoh/mrj_noncoh_decide.sv
rtl/noncoh/mrj_noncoh.sv
