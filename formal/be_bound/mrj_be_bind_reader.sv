// Reader bound checks, bound into every reader for simulation

bind mrj_corr_reader mrj_be_reader_check u_be_check (.*);
