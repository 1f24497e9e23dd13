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

Start decisions
---------------

Seq keeps the start samples in a RAM of one word a channel and only two bits
a channel in flip-flops: where the start sample lies against the next
boundary (in the next block, later, or already passed). The next block's
first sample is expected B samples after the last one, because ``RATE`` can
only be written while no channel is active. After every boundary seq reads the
start sample of each armed channel once and stores its place, and a start
computes the place of its own channel from the command. The boundary then
decides every armed channel in its own cycle, as the specification's "Start"
describes. A read goes into the probe register, and the start position of the
next first visit waits in a second register until its visit command. Between
boundaries the probe keeps the lowest channel that may start (armed, start in
the next block and seek done), so that the block's first visit needs no read.

A ``RATE`` write makes the input unit start a new block at the next strobe,
so the next boundary brings another first sample than expected. The input unit
reports the first sample of the block in progress (``trk_block_open_t``) from
the cycle after its first strobe. When that sample differs from the expected
one, or the rate has moved since the last boundary, seq takes it as the
expected sample and marks the place of every armed channel unknown, and the
reads that follow place them again, one a clock. A start command in the same
cycle is placed against the reported sample. Between a block's first strobe
and its boundary there are B x R = 2,640 cycles at every rate, far more than
64 reads need, so the first boundary after a ``RATE`` write decides in its own
cycle like every other.

A channel whose place is still unknown at the boundary is marked pending and
decided after it, one read a clock in channel order. This needs strobes far
faster than R, as in the ``MRJ_TRK_FAST_STROBES`` testbench builds. Only a pending channel
whose seek was done can start, so only such a channel holds back the visits
above it, and those channels are read first. The state, ``START_LATE`` and
``STOPPED`` of a pending channel change later than the specification places
them, up to the end of the block's visits or one clock for each pending
channel after the boundary, whichever comes later. The last visit can then go
out with ``last`` = 0 while a channel above it is pending, in which case seq
closes the block itself.

Code generator
--------------

Each channel's code settings and its code state between visits sit in one
code-state RAM of 64 words of 256 bits. A start writes the settings and queues
the channel in the seek order, a 64-entry FIFO of channel numbers. One seek
runs at a time. For an LFSR code (``mrj_trk_codegen_seek``) it steps both registers from chip 0 at one chip a
clock and stops with the window two chips before the start chip, writes that
state into the RAM and only then reports the seek done to seq.

Ctrl frees a stopped channel's table or memory-code slot as soon as seq shows
the channel stopped, and codegen drops the channel's seek in that same cycle.
It does so when seq shows the seek's own tag with the channel stopped, and a
seek still in the queue is dropped the same way when it leaves the queue,
before its first read.

For a visit the fetched state primes ``mrj_trk_codegen_advance``, which takes
over when the visit's first clock enters the lanes. The window holds 7 chips,
one or two of them history, and each clock shifts it by the 0 to 3 chips that
the lanes report as their step. Each register is looked ahead by three chips
(``mrj_trk_codegen_ahead``), with every reload condition decoded in parallel
from its count, so a step of three costs no chain of adders. The state after
the last step is written back at seq's write-back strobe.

Weil and memory-code channels use the same code-state word in another
layout. Their state is two chip streams (``mrj_trk_codegen_stream``), each
with up to 48 chips read ahead, the chip count, and the code chip and table
index of its next read. Chip n of a Weil code is the exclusive OR of the two
streams, one reading the residue table at index k and the other at k + w
modulo the prime. A memory code uses the first stream alone. The window is
simply the first 7 chips of the streams, and a step of 0 to 2 chips shifts
them out. Whenever a stream has room for 16 more chips it reads its next
chunk: one 16-bit word of the table (or a quarter of a memory-code row),
shifted into place two cycles later. A chunk stops at the end of the RAM
word, of the table, of the code and at both edges of the 0110100 insertion,
whose chips need no read. For example an L1C stream at table index 10,220
reads three chips (up to the prime 10,223), then a whole word from index 0.
At 2 chips a clock a stream needs one read every 8 clocks, so the one-port
RAMs have plenty of room for the other stream, the seek and APB.

A stream only hands a chunk over once its chips have arrived, so the state
written back never counts a chunk that is still in flight. That chunk is
simply read again in the next visit. Because the whole read-ahead is in the
state, a fetched Weil or memory-code state is primed exactly like an LFSR one
and needs no reads before the visit's first clock.

The seek of these codes is direct (``mrj_trk_codegen_direct``). It places the
window base two chips before the start chip, finds the base's table index
with one subtraction (or a serial remainder for codes longer than twice the
prime), and lets its own pair of streams read ahead until they are full. In
the unit tests an L1C or B1C seek took 24 to 33 cycles from the start
handshake to the seek done and a memory-code seek 21, against the
specification's 64 (``make test``, ``trk_codegen_l1c``, ``trk_codegen_b1c``
and ``trk_codegen_memory``). No visit read the same RAM during those seeks.

Each residue table is an instance of the acquisition engine's residue
module, with its own 1,024 x 16 RAM and builder, so both tables can build at
once. That module only builds for a new prime or an invalid table, so for
``TABLE_BUILD`` we first start a build for prime 0 and abort it, which
invalidates the table without changing its prime, and then start the real
build. A build of prime 10,243 took 6,150 cycles from the handshake to the
valid table (``make test``, ``trk_codegen_b1c``). The stream reads of the visit come first on every code RAM,
then those of the seek, and APB accesses take the cycles left. A ``RESIDUE``
word takes two table reads, and a memory-code access is held in a register
until its cycle comes, so its ready does not wait for the stream arbitration.

Streams reading a table of prime 3 or 5 cannot keep up with 2 chips a clock,
because every chunk stops at the end of the table (see the known issues).

Correlator
----------

The lane datapath (``mrj_trk_corr_lanes``) processes one clock of a visit
through a short pipeline. The aligner hands each lane its sample, the NCOs
form every lane's carrier and code phase from the clock's first sample by
constant-multiple adds, each lane wipes off the carrier with the 8-sector
table and picks the replica sign of its five taps from the chip window, and
ten adder trees, registered only at their sums, add the lane products into
the epoch sums. A clock that enters in cycle c takes its chip window in c + 1
and reaches the accumulators at the end of c + 3.

The word valid from the input unit arrives late in the cycle, so it must not
select the NCO inputs. Between visits the NCOs take the next visit's state from
its slot in every cycle, and the first word finds it already selected. The
carrier cycle count and the chips left in the epoch add each clock's advance
one cycle later, which keeps their adders off the path through the lane
phases.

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
write in the same cycle stays valid for the next cut. Since the one cut of a
visit always moves from the fetched epoch to the next, the slot keeps one bit
in place of the target epoch, which tells whether the entry is late. The
fetched state is not read after the visit's first clock, so at the visit's
end the slot takes the final state and holds it for the write-back. Records
leave for sync with the cycle count as their stamp, loop overruns go to ctrl
through a small queue, and every visit of a TIC block sends the state at the
block's first sample as a measurement.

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

A channel with a secondary code shifts the sign of each record's prompt I sum
into a 32-bit window in its state word. When W = min(32, Ns) new signs have
arrived, the record path writes the window, Ns - 1, the slot and E into the
channel's entry of the search RAM and queues the channel for the background
matcher (``mrj_trk_sync_match``). The record path then goes on with the other
channels' records. Three flags a channel (open, done and queued) follow the
search.

The matcher takes the queued channels one at a time. It streams the slot's
code through a 96-bit chip buffer, one 32-bit word of the secondary-code RAM
at a time, and takes from the last word only the chips below Ns, so the buffer
holds the code repeated from chip 0. A code of one word is read once
and appended from its register every clock. Each clock then compares the
window with eight consecutive phases by eight 32-bit population counts, and
the inverted candidate of a phase with m mismatches has W - m. Instead of
sorting out the best and the runner-up, we count the candidates that come
within E + 2. Sync is found when exactly one does and that one is within E,
which is the same rule. For example with E = 3, a window that matches phase 7
of the inverted code except for one sign gives that candidate 1 mismatch, and
sync is found if no other candidate has 5 or fewer. The result is the
polarity and the position of the window's newest sign, (f* + W - 1) mod Ns,
and goes back into the channel's search entry.

With the RAMs free a search takes ceil(Ns / 8) + 9 cycles from its turn in the
queue to the result (234 for Ns = 1,800). The channel's next record is read
from the queue only once its search is done. Until then it waits at the head
and holds up the records behind it, which the bounds make unreachable and an
assertion checks. That record reads the result together with its state and,
when sync was found, takes its pos from the newest sign's position plus one,
or plus the remainder of the epoch gap, exactly as an aligned record does. It
is the first aligned record and sends the ``SEC_SYNC`` status.

An aligned channel with a secondary code reads the code word that holds chip
pos, which adds three cycles to its record. When that chip differs from the
polarity bit, all ten sums are negated at 27 bits, because -2^21 has no 22-bit
negative. Intervals, the four-quadrant flag and the data bits then follow the
aligned rules with Ns as the period. A B1I channel with NH20, for example,
makes one data bit every 20 epochs, from pos 0 to pos 19.

The secondary-code RAM serves three users. The record path's chip reads come
first, the matcher's reads second, and an APB access waits with ``pready_o``
low for a free cycle. Once its buffer is full the matcher reads a word every
four clocks, so the bus is never held for long.

A start clears the channel's flags. If the new run writes a window while the
matcher still works on the old run's window, the old result is dropped and the
new window is searched when its queue entry comes up.

Loops
-----

The loops take one interval at a time. The loop state and the settings of a
channel (574 bits) sit in five 256 x 32 RAMs, four words a channel, which is
about half the macro area of nine 64 x 64 RAMs. An interval reads its
channel's entry into the entry register, runs ``mrj_trk_loops_core`` and
writes the entry back, unless the channel was restarted meanwhile. The core
keeps no loop state of its own. It reads the fields from the entry register
and writes each new value straight into it, so the state exists once in
flip-flops.

The core runs a vectoring CORDIC (one iteration a clock, 18 clocks a
vector) on the prompt, early and late sums, and a small ALU steps through a
fixed micro-program for the C/N0 sums and estimate, the lock value, the
discriminators and the carrier and code filters. The ALU has a 72-bit adder, a
rounding shifter, a multiplier that takes eight bits of its second operand a
clock and a serial divider, so there is no divide operator and no wide
multiplier. The multiplier holds neither operand, because the sources of a
step do not change until it ends. It counts the digits and shifts each partial
product into place.

Most intermediate values are short-lived, so the program uses two 72-bit
temporaries. The C/N0 value before its clamp has a 30-bit register, and of
num and den only the signs are kept once their logarithms are taken. The
code word is kept as its offset from w0 and clamped through that offset. The
CORDIC's angles and magnitude are read off its rotation registers in the done
cycle, and for VE and VL the core keeps only whether the magnitude is above
that of P.

An update takes up to 153 cycles in the core (the longest that the
``trk_loops`` tests report) and nine more for the RAM accesses, so 64 queued
intervals take about 10,400 cycles, within the specification's 16,384.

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

The slots and tables in use are decoded in the same cycle from the channels
ctrl treats as active. A stop of an armed channel therefore frees its slots
and table as soon as seq shows the channel stopped. That is two cycles after
the stop access completes, the first cycle in which a later access can be
decided.

The channel status (``CH_STATUS``, ``CH_LOCK``, ``CH_CN0``,
``CH_OVERRUNS``) is one RAM word a channel, fed by the status streams of corr,
sync and the loops, and swept to zero after reset. Stale items are taken and
dropped by their tag. The measurements go into four 64 x 64 RAMs in the
cycle they arrive, with a VALID flip-flop a channel that is cleared for the
channels not measured in a TIC block.

The data FIFO keeps the epoch and bits of its 32 words in a 64 x 64 RAM, of
which only half is used because no smaller macro exists. The channel and tag
of every word stay in flip-flops, and the oldest word is also held in a head
register, so ``DATA_INFO``, ``DATA_EPOCH`` and ``DATA_WORD`` answer without
wait states. A pop reads the next word from the RAM in its own cycle, and the
head takes it in the next cycle, which is the setup phase of the next APB
transfer at the earliest. A push that meets this read waits one cycle in a
staging register. That is enough because sync pushes at most every other
cycle, and an assertion checks it.

Three groups of state stay in flip-flops, because the specification needs
all of it at once or without wait states. The 512 event bits must answer a
``CH_EVENTS`` access at once, and ``CH_EVENT_SUM0`` and ``CH_EVENT_SUM1`` follow
every event bit and every ``EVENT_MASK`` write without delay. The 616 bits of
the four loop profiles are global registers, and the loops take all four
profiles as register values. The shared code resources of every started
channel (its memory slot or residue table and its secondary slot, 9 bits a
channel) decide whether a write to a slot or table is refused, and that is
decided in the first cycle of the access.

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
   * - seq
     - Start samples
     - 64 words of 64 bits, the lower 32 used
   * - codegen
     - Seek order
     - 64 channel numbers
   * - codegen
     - Memory codes
     - 1,024 x 64
   * - codegen
     - Residue tables
     - Two 1,024 x 16, one a table
   * - corr
     - NCO state, sums, pending updates
     - 64 words each, in 64-bit columns
   * - sync
     - Records, sync state
     - 64 words each, in 64-bit banks
   * - sync
     - Search entries
     - 64 x 64, with a bit mask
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
     - Data FIFO
     - 64 x 64, 32 words used
   * - ctrl
     - Measurements
     - Four 64 x 64

The measured SRAM bits, macros, flip-flops and setup slack of the product build
are in the README with the make target that measured them.
