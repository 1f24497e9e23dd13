rtl/corr/mrj_corr_branch.sv
rtl/corr/mrj_corr_array.sv
rtl/corr/mrj_corr_requant.sv
rtl/corr/mrj_corr_dump.sv
rtl/corr/mrj_corr_banks.sv
rtl/corr/mrj_corr_reader.sv
rtl/corr/mrj_corr.sv
