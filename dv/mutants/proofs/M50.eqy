# M50 against the unmutated sync, both read on the formal build

[gold]
read_slang -D SYNTHESIS @GOLD:rtl/trk_formal.f@ --top mrj_trk_sync
prep -top mrj_trk_sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS @GATE:rtl/trk_formal.f@ --top mrj_trk_sync
prep -top mrj_trk_sync
setundef -zero -init

# Registers, RAM ports and outputs. A RAM matched by name is left out of
# every partition, so we match its wrapper's inputs as well, which proves its
# writes equal. The data-word flag may differ between the write step and the
# next update step, and is checked only through data_valid_o.
[match *]
nodefault
gold-nomatch data_pending_q
gate-nomatch data_pending_q
gold-match *_q
gold-match /[a-z_]+_o/
gold-match /.*ram\.(req|we|addr|wdata|bmask)_i/

# Whole buses, to keep the partition count down
[collect *]
join /[a-z_]+_o/
join /.*ram\.(req|we|addr|wdata|bmask)_i/

# data_valid_o needs the step sequence, so we prove the step register in its
# partition rather than cut it in front.
[partition *]
merge step_q data_valid_o

[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
