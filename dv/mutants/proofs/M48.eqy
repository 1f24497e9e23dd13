# M48 against the unmutated correlator, both read on the layout build

# eqy leaves a memory that matches by name out of every partition, so its
# contents would be assumed equal. We map the RAM models to flops to have them proved.
# The flops then get a power-up value, because with an undefined one the sat
# strategy's constraints contradict each other and any register partition passes.
[gold]
read_slang -D SYNTHESIS @GOLD:rtl/trk_pnr.f@ --top mrj_trk_corr
prep -top mrj_trk_corr
memory_map
setundef -zero -init

[gate]
read_slang -D SYNTHESIS @GATE:rtl/trk_pnr.f@ --top mrj_trk_corr
prep -top mrj_trk_corr
memory_map
setundef -zero -init

# Whole nets, no alias buffers and no adder-tree nodes as cut points. With 20
# lanes the bit-level split gives about 26000 partitions and misses the time limit.
[options]
insbuf off

[match *]
gold-nomatch /.*\.g_node\[\d+\]\..*/

[collect *]
join *

# SAT stalls on a few wide cones that are equal in structure (the slot update
# and the NCO phases). These time out and go to PDR, which folds them at once.
[strategy sat]
use sat
depth 5
timeout 5

[strategy pdr]
use sby
engine abc pdr
