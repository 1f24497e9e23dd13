// FFT and noncoh bound checks, bound for the top-level simulation, where the
// units' neighbours drive them

bind mrj_fft mrj_be_fft_check u_be_check (.*);
bind mrj_noncoh mrj_be_noncoh_check u_be_check (.*);
