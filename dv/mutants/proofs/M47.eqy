# M47 against the unmutated aligner in its lane context on the formal build: every output the lanes read is equal in every cycle from reset on, an unbounded proof by PDR

# Gold powers up at zero and gate at any value. An undefined gold bit would
# count as a don't-care, so no output may rest on a register never written.
[gold]
read_slang -D SYNTHESIS @GOLD:rtl/trk_formal.f@ @GOLD@/dv/mutants/proofs/mrj_trk_corr_align_context.sv --top mrj_trk_corr_align_context
prep -flatten -top mrj_trk_corr_align_context
setundef -zero -init

[gate]
read_slang -D SYNTHESIS @GATE:rtl/trk_formal.f@ @GATE@/dv/mutants/proofs/mrj_trk_corr_align_context.sv --top mrj_trk_corr_align_context
prep -flatten -top mrj_trk_corr_align_context

# Only the ports are matched, and the outputs form one partition. An internal
# match would cut the pointer or the visit state loose from the inputs that set it.
[match *]
nodefault
gold-match clk_i,rst_ni,word_valid_i,word_i,skip_i,lanes_i,taken_i
gold-match clock_o,first_o,last_o,avail_o,samples_o,hold_o

[collect *]
group clock_o,first_o,last_o,avail_o,samples_o,hold_o

[strategy pdr]
use sby
engine abc pdr
