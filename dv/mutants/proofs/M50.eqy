# M50 against the unmutated sync, both read on the formal build

[gold]
read_slang -D SYNTHESIS @GOLD:rtl/trk_formal.f@ --top mrj_trk_sync
prep -top mrj_trk_sync

[gate]
read_slang -D SYNTHESIS @GATE:rtl/trk_formal.f@ --top mrj_trk_sync
prep -top mrj_trk_sync

# Registers, memories and outputs
# The data-word flag may differ between the write step and the next update
# step, and is checked only through data_valid_o.
[match *]
nodefault
gold-nomatch data_pending_q
gate-nomatch data_pending_q
gold-match *_q
gold-match /[a-z_]+_o/
gold-match u_state_ram.wdata_i
gold-match u_record_ram.wdata_i

# Whole buses, to keep the partition count down
[collect *]
join /[a-z_]+_o/
join u_state_ram.wdata_i
join u_record_ram.wdata_i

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
