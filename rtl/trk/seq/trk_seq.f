+incdir+rtl/common
rtl/trk/seq/mrj_trk_seq.sv
