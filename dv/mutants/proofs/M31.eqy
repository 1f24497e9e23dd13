# M31 against the unmutated wipeoff, both read on the formal build

[gold]
read_slang -D SYNTHESIS @GOLD:rtl/formal.f@ --top mrj_wipeoff
prep -top mrj_wipeoff
setundef -zero -init

[gate]
read_slang -D SYNTHESIS @GATE:rtl/formal.f@ --top mrj_wipeoff
prep -top mrj_wipeoff
setundef -zero -init

[strategy simple]
use sat
depth 5
