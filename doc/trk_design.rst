Marjoram tracking engine design
===============================

The tracking engine follows up to 64 satellites after acquisition. It is
channel-serial: samples are collected into blocks of 2,640 cycles, and while
the next block arrives every running channel is visited once and processes
the whole block at up to 20 samples a clock. A visit takes 33 cycles at every
rate, so 64 channels fit into a block with room to spare, and one set of
correlators, one code generator and one loop datapath serve all channels. A
channel's state lives in RAM between its visits.

What is visible at the ports and registers, the bit-true arithmetic and the
order rules are defined in the tracking engine's interface specification and
not repeated here. Its section titles are given in quotes.

Block diagram
-------------

::

   sample_i
      |
      v
    input --lane words--> corr ---records---> sync ---intervals---> loops
      ^                   ^  |                  |                     |
      | reads    visits,  |  | step      data words,                |
      |          access   |  v           status                     |
     seq -------------> codegen                 |         updates   |
      ^                   (chip window)         v                   |
      | starts, stops                         ctrl <--- status -----+
      +------------------------------------- ctrl             corr <+
                                               ^
                                      APB <----+

The sequencer (seq) schedules the visits, the input unit holds the two-block
sample buffer, the code generator (codegen) supplies the chip window of each
visit clock and the correlator (corr) mixes, correlates and cuts epochs. Sync
and loops work on epochs and intervals, far slower than the visits, and ctrl
holds the registers, the configuration and everything firmware reads.
``mrj_trk_top`` only wires the units and synchronizes the reset. Every
transfer between units is a valid and ready handshake carrying a packed struct
of ``mrj_trk_pkg``, except the lane stream of a visit and its strobes, which
cannot stall.

Blocks and visits
-----------------

The input unit counts strobes and writes each sample into one of two banks of
the sample buffer, one lane word of P samples a row, so a visit reads one row
a clock. When the last sample of a block arrives it reports the block to seq
and switches banks.

At that boundary seq decides the starts and stops and takes the running
channels as the block's visit list. It then sends the visits in channel order,
one 33-cycle frame each and back to back. A frame begins with the visit
command and the fetch strobe of its channel, the lane-word reads start two
cycles before the visit's first clock, twelve cycles after the fetch, and the
frame also carries the write-back strobe of the visit before, six cycles after
that visit's last clock. A channel's next fetch is therefore at least a block
away from its own write-back, and no forwarding is needed even with one
channel running. A cut clock (below) stalls the whole schedule for one cycle,
so a visit with a cut takes 34 cycles.

A start visit is the exception to the fixed frame. Its first lane word can be
any word of the block, and when the start sample lies late in the block that
word enters the lanes after the next visit's fetch. Corr therefore keeps two
visit slots, and codegen holds a fetched entry until its window advance has
handed the previous visit its primed state (finding T7 of the design review).

Code generator
--------------

Each channel's LFSR settings and its code state between visits sit in one
code-state RAM of 64 words. A start writes the settings and queues the channel
in the seek order, a 64-entry FIFO of channel numbers. One seek runs at a time
(``mrj_trk_codegen_seek``): it steps both registers from chip 0 at one chip a
clock and stops with the window two chips before the start chip, writes that
state into the RAM and only then reports the seek done to seq.

For a visit the fetched state primes ``mrj_trk_codegen_advance``, which takes
over when the visit's first clock enters the lanes. The window holds 7 chips,
one or two of them history, and each clock shifts it by the 0 to 3 chips that
the lanes report as their step. Each register is looked ahead by three chips
(``mrj_trk_codegen_ahead``), with every reload condition decoded in parallel
from its count, so a step of three costs no chain of adders. The state after
the last step is written back at seq's write-back strobe.

The memory-code RAM (16 slots of 4,096 chips, 64-bit rows) and its APB path
are built, but Weil and memory-code windows and the residue tables are not
yet (see the known issues).

Correlator
----------

The lane datapath (``mrj_trk_corr_lanes``) processes one clock of a visit
through a short pipeline. The aligner hands each lane its sample, the NCOs
form every lane's carrier and code phase from the clock's first sample by
constant-multiple adds, each lane wipes off the carrier with the 8-sector
table and picks the replica sign of its five taps from the chip window, and
ten pipelined adder trees sum the lane products into the epoch sums. A clock
that enters in cycle c takes its chip window in c + 1 and reaches the
accumulators at the end of c + 3.

When the prompt phase of some lane crosses the end of the code period, the
clock stops at that lane. The lanes after it are held and processed in one
extra clock, the cut clock, after the new epoch has started from zero sums.
At the cut the five sums of the old epoch leave as the epoch record and the
pending loop update is applied to the new epoch's words and start. Because a
visit is far shorter than any code period, a visit holds at most one cut.

Around the lanes, corr keeps three channel RAMs: the NCO state with the
channel's settings and the loop state of the last applied update, the sums,
and the pending update, whose valid bits are flip-flops. The fetch reads the
state and the pending entry into a visit slot, and the sums are read as the
visit's first word arrives. A loop write that lands between the fetch and
the cut also updates the slot's copy, so no update is lost to the visit
(finding T1). At the cut the entry is applied and cleared, except that a loop
write in the same cycle stays valid for the next cut. Records leave for sync
with the cycle count as their stamp, loop overruns go to ctrl through a small
queue, and every visit of a TIC block sends the state at the block's first
sample as a measurement.

Epoch processing
----------------

Corr writes each record into sync's record RAM and the channel number into
the epoch queue. Sync takes the records in queue order, one at a time. It
reads the record and the channel's sync state, checks the run tag and the
epoch continuity, and runs bit synchronization, the bit position, the coherent
interval sums and the data bits. Closed intervals go to the loops, full data
words to ctrl's FIFO, and status changes and events to ctrl. The state is then
written back. Before bit sync the histogram and after it the open interval
share the same bits of the state word, because a channel needs only one of
them at a time.

The secondary-code RAM (8 slots of 2,048 chips) and its APB path are built.
The background matcher and the secondary wipe-off are not, so a channel with
a secondary code stays unaligned and passes one-epoch intervals.

Loops
-----

The loops take one interval at a time. The loop state and the settings of a
channel (574 bits) sit in five 256 x 32 RAMs, four words a channel, which is
about half the macro area of nine 64 x 64 RAMs. An interval reads its
channel's entry, runs ``mrj_trk_loops_core`` and writes the new state back,
unless the channel was restarted meanwhile.

The core runs a vectoring CORDIC (one iteration a clock, 18 clocks a
vector) on the prompt, early and late sums, and a small ALU steps through a
fixed micro-program for the C/N0 sums and estimate, the lock value, the
discriminators and the carrier and code filters. The ALU has a 72-bit adder, a
rounding shifter, a multiplier that takes eight bits of its second operand a
clock and a serial divider, so there is no divide operator and no wide
multiplier. An update takes up to 154 cycles in the core and 163 with the RAM
accesses, so 64 queued intervals take about 10,400 cycles, within the
specification's 16,384.

Control
-------

Ctrl decodes every APB access in its first cycle. Global registers and
``CH_EVENTS`` answer at once, and accesses to the configuration, status,
measurement and code windows hold ``pready_o`` low while their RAM or unit
serves them.

The configuration of a channel is kept as its 19 register words in two RAMs
(words 0 to 15 and 16 to 18), so a start reads the whole window in 16 cycles.
The start checks run in three registered steps. The accepted start is then
offered to codegen, corr, sync and the loops, each of which keeps what it
needs and clears the channel's state, and only when all four have taken it
does seq see the start. For four cycles after that ctrl treats the channel as
active with its new tag, because seq shows the new tag two cycles after the
start.

The channel status (``CH_STATUS``, ``CH_LOCK``, ``CH_CN0``,
``CH_OVERRUNS``) is one RAM word a channel, fed by the status streams of corr,
sync and the loops, and swept to zero after reset. Stale items are taken and
dropped by their tag. The event bits are flip-flops because ``CH_EVENT_SUM0``
and ``CH_EVENT_SUM1`` need all of them at once. The measurements go into four
64 x 64 RAMs in the cycle they arrive, with a VALID flip-flop a channel that
is cleared for the channels not measured in a TIC block. The data FIFO holds
32 words in flip-flops, so the three data registers answer without wait
states.

Memories
--------

Every RAM goes through the wrappers of the acquisition engine, which map
arrays above 4,096 bits to SRAM macros of the PDK.

.. list-table::
   :header-rows: 1

   * - Unit
     - RAM
     - Organisation
   * - input
     - Sample buffer
     - Two banks of 33 lane words
   * - codegen
     - Code state
     - 64 words, 4 slices of 64 bits
   * - codegen
     - Seek order
     - 64 channel numbers
   * - codegen
     - Memory codes
     - 1,024 x 64
   * - corr
     - NCO state, sums, pending updates
     - 64 words each, in 64-bit columns
   * - sync
     - Records, sync state
     - 64 words each, in 64-bit banks
   * - sync
     - Secondary codes
     - 512 x 32
   * - loops
     - Loop state and settings
     - Five 256 x 32 banks, four words a channel
   * - ctrl
     - Configuration
     - 1,024 x 32 and 256 x 32
   * - ctrl
     - Status
     - 64 words
   * - ctrl
     - Measurements
     - Four 64 x 64

The measured SRAM bits, macros, flip-flops and setup slack of the product build
are in the README with the make target that measured them.
