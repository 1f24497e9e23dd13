rtl/wipeoff/mrj_wipeoff.sv
