Marjoram tracking engine interface specification
================================================

The tracking engine follows up to 64 satellites that the acquisition engine
has found. Every channel runs its own carrier and code NCOs, correlates the
sample stream with five replicas of its code (very early, early, prompt, late
and very late) and closes a carrier loop and a code loop on the sums. It also
finds the data-bit boundaries or the secondary-code phase of its signal,
extracts the data bits and keeps lock and C/N0 indicators. The engine is
channel-serial. Samples are collected in blocks of 2,640 clock cycles, and in
each block the engine visits every running channel once and processes that
channel's samples of the previous block at up to 20 samples a clock. Firmware
configures and starts channels through APB4 registers and reads measurements,
data words and events.

This document is what a verifier needs to build a bit-true, closed-loop model
and what the unit designers build against. Every number below is normative.
Arithmetic is exact integer arithmetic unless a width is stated. ``>>>`` is an
arithmetic shift right (rounding toward minus infinity), ``mod`` always returns
a non-negative value, and ``floor`` and ``abs`` have their usual meaning. The
rounded shift is

``rshr(x, k) = (x + 2^(k-1)) >>> k`` for k of at least 1, and
``rshr(x, 0) = x``.

The build parameters are the channel count ``NCH`` (64 in the product build,
8 in the layout build, 4 in the formal build) and the lane count ``NL`` (20,
20 and 2).

Ports
-----

The ports follow the acquisition engine's top, ``mrj_top``, except that the
APB address has 16 bits. At chip level both engines take the same sample
port.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Engine clock, 81.84 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``sample_valid_i``
     - in
     - 1
     - One-cycle strobe, one sample a strobe
   * - ``sample_i``
     - in
     - 4
     - Sample, as in the acquisition engine
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, valid with ``pready_o``
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, registered

Clock and reset
---------------

There is one clock and one reset. ``rst_ni`` is synchronized inside the block
(two stages). It asserts the internal reset at once and releases it on the
second rising edge after ``rst_ni`` rises. While the internal reset is
asserted:

* ``pready_o`` is low, so an APB transfer started during reset or in the first
  cycle after ``rst_ni`` rises completes with wait states once the internal
  reset has released, and behaves exactly as it would in an idle engine;
* ``sample_valid_i`` is ignored, and neither the sample counter nor the block
  position counts;
* ``irq_o`` is low.

Reset stops every channel, clears every event, counter and error, empties the
data FIFO and the internal queues, marks both residue tables invalid and
returns every register to its reset value. The run tags return to 0. RAM
contents are not cleared: the channel configuration, the memory codes, the
secondary codes and the measurement words keep whatever they held, so
firmware writes a channel's whole configuration before its first start.
Measurement words read back as they are, and ``MEAS_INFO.VALID`` (a flop) is
0 after reset. Datapath state (NCOs, accumulators, loop filters) is not reset
and is initialized when a channel starts.

Samples and time base
---------------------

Sample format
~~~~~~~~~~~~~

``sample_i[1:0]`` is I and ``sample_i[3:2]`` is Q. In each pair the upper bit
is the sign (1 is negative) and the lower bit the magnitude (1 is 3, 0 is 1),
so each component is one of -3, -1, +1, +3.

Rate and blocks
~~~~~~~~~~~~~~~

``RATE`` selects one of three sample rates. The front end strobes
``sample_valid_i`` once every R cycles, and a block is 2,640 cycles long.

.. list-table::
   :header-rows: 1

   * - ``RATE``
     - Sample rate
     - R (cycles a sample)
     - Samples a block, B
     - Lanes used, P
   * - 0
     - 20.46 Msps
     - 4
     - 660
     - 20
   * - 1
     - 4.092 Msps
     - 20
     - 132
     - 4
   * - 2
     - 2.046 Msps
     - 40
     - 66
     - 2

B is 33 P for every rate, and 31 blocks make exactly 1 ms. A rate whose P
exceeds ``NL`` is refused, so the formal build runs only at 2.046 Msps.

Strobes must be at least R cycles apart. The first strobe after a ``RATE``
write also comes at least the new R cycles after the strobe before it. The
engine counts samples, not cycles, so a front end that strobes faster only
risks the sample-buffer overrun described in "Bounds".

The sample index of a strobe is the value ``SAMPLE_COUNT`` had before the
strobe counted it. ``SAMPLE_COUNT`` starts at 0 after reset, counts every
strobe outside reset and wraps at 2^32. Start samples and TIC samples are
sample indices.

The block position counts the strobes from 0 to B - 1 and then wraps. The
first strobe after reset, and the first strobe after a ``RATE`` write
completes, is position 0 of a new block. ``BLOCK_COUNT`` counts completed
blocks and wraps at 2^32. Only reset clears it, and the partial block before
a ``RATE`` write is not counted. A block is complete when the
strobe of its position B - 1 arrives, and that cycle is the block's
**boundary**. Channel starts and stops, and the visit list of the block, are
decided at its boundary (see "Channels").

TIC
~~~

``TIC_PERIOD`` sets the TIC period T in blocks, and 0 turns the TIC off. A
counter counts the blocks that start (the strobe of position 0) while T is
not 0. When it reaches T the block that has just started is a **TIC block**
and the counter returns to 0. A write to ``TIC_PERIOD`` or to ``RATE`` clears
the counter, so the first TIC block after a write of T is the T-th block that
starts after it. For example T = 31 gives a TIC every millisecond.

At a TIC every channel's measurement entry is rewritten with the state at the
first sample of the TIC block (see "Measurements"). When the last visit of the
TIC block has ended, or within four cycles of the block's boundary when no
channel runs, ``TIC_COUNT`` increments, ``TIC_SAMPLE`` takes the sample index
of the TIC block's first sample and ``IRQ_STATUS.TIC`` is set.

Channels
--------

Channel states
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - ``STOPPED``
     - 0
     - Not visited. Configuration may be written.
   * - ``ARMED``
     - 1
     - Started, waiting for the block that holds its start sample
   * - ``RUNNING``
     - 2
     - Visited once in every block
   * - ``STOPPING``
     - 3
     - Running, stop seen at the next boundary

A channel is active when it is not ``STOPPED``. Configuration writes to an
active channel, and starts of an active channel, are refused with
``ERR_BUSY``.

Start
~~~~~

``CH_CMD`` with ``START`` starts the channel whose number it carries. The
configuration window must then hold the start values: the carrier word
``CARR_WORD``, the code word (``CODE_WORD`` and ``CODE_WORD_INT``), the start
code phase (``START_CHIP`` and ``START_FRAC``) and the start sample index
``START_SAMPLE`` at which these values hold. The checks of "Start checks" run
before the access completes. An accepted start increments the channel's run
tag, clears its events, counters, sync state and loop state, and makes it
``ARMED``.

An armed channel first brings its code generator to the start chip (the
**seek**). LFSR channels step their registers from chip 0 at one chip a
clock, and Weil and memory channels compute their indices directly. Seeks run
one at a time, in the order of the start writes, and each takes at most
C + 64 cycles for an LFSR code of C chips and 64 cycles otherwise.

At every boundary, with F the sample index of the first sample of the block
just completed, each armed channel computes ``d = (START_SAMPLE - F) mod
2^32``:

* d below B and the seek done: the channel becomes ``RUNNING`` and is visited
  in this block, from position d. Earlier samples of the block are not
  processed.
* d below B with the seek not done, or d of at least 2^31: the start is late.
  The channel returns to ``STOPPED`` and sets its ``START_LATE`` event.
* otherwise the channel stays armed.

With no other seek queued, a start is never late when its start sample
arrives at least C + 64 cycles after the access completes. For example a C/A
channel started at 20.46 Msps with ``START_SAMPLE`` 20,000 samples (about 2.4
blocks) after the current ``SAMPLE_COUNT`` runs from exactly that sample.

Stop
~~~~

``CH_CMD`` with ``STOP`` stops a channel. An armed channel returns to
``STOPPED`` at once and its seek is dropped. A running channel becomes
``STOPPING``, and at the next boundary it becomes ``STOPPED`` and is not
visited in that block or later. The last sample it processed is therefore the
last sample of the block before. Either way the ``STOPPED`` event is set. A
stop of a stopped or stopping channel has no effect and is not refused.

Work of the stopped run that is still in flight (a record, an interval, an
update or a secondary-code search) is completed and can still push data words,
but its updates are never applied. The channel's status, counters, events and
last measurement stay readable until the next start.

Run tags
~~~~~~~~

Every channel has a 2-bit run tag that increments (modulo 4) at each accepted
start. Every record, interval, update, search result and data word carries the
tag of the run that made it. Sync, the loops and the correlator drop every
item whose tag differs from the channel's current tag, so work of an old run
never reaches a new run of the same channel. A channel can wrap its tag only
by four starts, which need at least three stops seen at boundaries. Firmware
must not start a channel more than three times within 20,000 cycles, the
bound on an item's time in flight (see "Bounds").

Visits
~~~~~~

The channels that are ``RUNNING`` or ``STOPPING`` after the starts and stops
of a boundary form the block's visit list. The engine visits them once each,
in increasing channel number, while the next block is being received. A visit
processes the B samples of the block (fewer in a start block) at P samples a
clock and takes 33 cycles, or 34 when it contains a code epoch (see "Epochs
and the epoch cut"). A start visit takes as long, and its clocks before the
lane word that holds the start sample are idle. Visits are back to back. All
visits of block k end before the first visit of block k+1 begins.

A visit never waits for the bus or for any other unit. The state of a
channel is fetched before its visit, during the visit before it when both are
in one block, and written back after it, during the visit after it. Two visits
of one channel are in different blocks, and the fetch of the second always
comes after the write-back of the first, also when only one or two channels
run. No forwarding is needed, and a channel's visit always starts from the
state its previous visit left.

Code generation
---------------

Code sources
~~~~~~~~~~~~

Each channel takes its code from one of three sources, selected by
``MODE.SOURCE``. The code is a sequence of C chips ``c(n)`` of value 0 or 1,
repeated with period C (``CODE_LEN``). A chip of value 0 is +1 and a chip of
value 1 is -1.

.. list-table::
   :header-rows: 1

   * - ``SOURCE``
     - Code
     - Definition
   * - 0
     - LFSR pair
     - As "LFSR codes" in the Marjoram-ACQ interface specification, with the
       channel's ``LFSR_A*`` and ``LFSR_B*`` fields
   * - 1
     - Weil code
     - As "Weil codes" there, with the residue table that ``MODE.TABLE``
       selects, that table's prime as Np, and the channel's ``WEIL`` fields
       and ``MODE.TRUNCATE``
   * - 2
     - Memory code
     - ``c(n)`` is chip n of the memory-code slot ``MODE.MEM_SLOT``

GPS L1 C/A, BeiDou B1I and GLONASS L1OF use the LFSR pair (B1I with the
short-cycle reload), GPS L1C and BeiDou B1C use Weil codes, and Galileo E1 B
and C use memory codes.

Code memories
~~~~~~~~~~~~~

There are 16 memory-code slots of 4,096 chips, 8 secondary-code slots of
2,048 chips and two residue tables of 16,384 entries. Chip n of a slot is bit
n mod 32 of the slot's word n div 32. A slot or table is in use when an active
channel names it: a memory-code slot by ``MODE.SOURCE`` 2 and ``MEM_SLOT``, a
secondary slot by a nonzero ``SECONDARY.LENGTH`` and ``SEC_SLOT``, a table by
``MODE.SOURCE`` 1 and ``TABLE``. Writes to a slot in use are refused with
``ERR_SLOT_USED``. Reads are always allowed.

A write to ``TABLE_BUILD`` builds residue table t for the prime it gives, with
the acquisition engine's incremental-squares method: the table is cleared,
then ``x^2 mod Np`` is marked for x = 1 to (Np - 1)/2. The table is invalid
from the write until the build completes, and its prime changes only when the
build completes. A build takes at most 1,024 + (Np - 1)/2 + 32 cycles. The
two tables have their own builders and can build at once.

Correlation
-----------

All definitions in this part are per sample of one channel. Let s count the
channel's samples, s = 0 at its start sample. How samples are grouped into
visits, lanes and clocks never changes a value, and every lane computes the
exact values below (see "Lanes").

Carrier NCO and mixing
~~~~~~~~~~~~~~~~~~~~~~

The carrier phase is a 64-bit value ``Phi(s)``, whose upper 32 bits are the
whole-cycle count and lower 32 bits the phase ``phi(s)``. ``Phi(0)`` is 0.
With ``omega(s)`` the carrier word in force for sample s, a 32-bit two's
complement value,

``Phi(s+1) = (Phi(s) + omega(s)) mod 2^64``, with ``omega(s)`` sign-extended.

``omega(0)`` is ``CARR_WORD``, and the word changes only at epoch cuts (see
"Loop updates"). A positive word is a positive frequency, ``omega x fs /
2^32`` Hz at the sample rate fs.

The top three bits of ``phi(s)`` select the sector q of the acquisition
engine's 8-sector table (see "Carrier wipe-off" there, cos and sin within
+-2). The mixed sample is

``Im = I cos + Q sin`` and ``Qm = Q cos - I sin``,

each within +-9. This multiplies the sample by the conjugate of the carrier
replica, so a signal whose phase leads the replica gives a positive angle of
the prompt sum.

Code NCO
~~~~~~~~

The prompt code phase ``X(s)`` is a signed integer in units of 2^-32 chip,
measured from the start of the current epoch. ``X(0)`` is ``START_CHIP x 2^32
+ START_FRAC``, with ``START_CHIP`` below C. The code word ``w(s)`` is an
unsigned 33-bit value, in units of 2^-32 chip a sample, so it is below 2 chips
a sample. ``w(0)`` is ``CODE_WORD_INT x 2^32 + CODE_WORD``.

For each sample, ``Y = X(s) + w(s)``. When Y is below ``C x 2^32``,
``X(s+1) = Y``. Otherwise sample s+1 is the first sample of a new epoch and

``X(s+1) = Y - C x 2^32 + sigma x 2^31``,

where sigma is the code-phase step of the update applied at this cut (+1,
-1 or 0, see "Loop updates"). A step of -1 starts the new epoch half a chip
early, so that epoch lasts C + 1/2 chips, and a step of +1 makes it last
C - 1/2 chips. ``X`` is therefore within -2^31 and ``C x 2^32 - 1``, and a
step never makes a second crossing.

Epochs and the epoch cut
~~~~~~~~~~~~~~~~~~~~~~~~

Epoch 0 holds the samples from the start sample to the first crossing, and
every crossing starts the next epoch. The epoch count is 32 bits and wraps.
The **cut** of epoch e+1 is the step between the last sample of epoch e and
the first sample of epoch e+1. It is made in the visit that processes the
first sample of epoch e+1. At the cut the five sums of epoch e become the
channel's epoch record for epoch e, the sums restart from zero, and the
pending loop update, if any, is applied.

Within a clock, the lanes from the new epoch's first sample on are held to
the next clock, so every clock adds into one epoch only. This is why such a
visit takes 34 cycles. The code period must be longer than a visit. C of at
least 128 chips and a code word within the limit of "Start checks" together
allow at most one cut per visit.

No record is made for epoch 0, which is normally partial.

Replica and taps
~~~~~~~~~~~~~~~~

The five taps sit at fixed offsets from prompt, in units of 1/16 chip, with
d1 (``TAPS.NEAR``) from 1 to 8 and d2 (``TAPS.FAR``) from d1 to 16:

.. list-table::
   :header-rows: 1

   * - Tap
     - Index
     - Offset o
   * - Very early (VE)
     - 0
     - +d2
   * - Early (E)
     - 1
     - +d1
   * - Prompt (P)
     - 2
     - 0
   * - Late (L)
     - 3
     - -d1
   * - Very late (VL)
     - 4
     - -d2

An early tap is ahead in code phase. For sample s the phase of a tap is
``Xt = X(s) + o x 2^28``, its chip is ``n = floor(Xt / 2^32) mod C`` (so taps
beyond either end of the epoch read the neighbouring chips of the periodic
code) and its replica value is ``r = (1 - 2 c(n))``. With ``MODE.BOC`` set,
r is negated when bit 31 of ``Xt mod 2^32`` is 1, which is the BOC(1,1) sine
sub-carrier (+1 in the first half of each chip, -1 in the second).

Sums and records
~~~~~~~~~~~~~~~~

For each tap the correlator sums ``Im x r`` and ``Qm x r`` over the samples of
an epoch, as 22-bit two's complement values (modulo 2^22). The sums are exact
for epochs of up to 233,016 samples, which covers every signal above up to
10 ms at 20.46 Msps.

.. list-table:: Epoch record
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - channel
     - log2 NCH
     - Channel number
   * - tag
     - 2
     - Run tag
   * - epoch
     - 32
     - Epoch count e of the integrated epoch
   * - sums
     - 5 x 2 x 22
     - I and Q sum of each tap, in tap index order

Lanes
~~~~~

A visit clock processes up to P consecutive samples, lane k taking the k-th.
The lanes form their phases from the channel's state at the clock's first
sample by constant-multiple adds: ``phi + k x omega`` modulo 2^32 and
``X + k x w``, the second exact in 38 bits (a 6-bit chip offset and the
32-bit fraction). The NCOs then advance by P times their words, or by as many
words as the clock processed. Because these sums are exact, the lanes give
exactly the per-sample values above and the model needs no lane structure.

The code generator supplies, for each clock, a window of 7 consecutive chips
(one or two of them chips of history before the prompt's chip) from which
every lane and tap selects its chip. The window never steps backward. It keeps
two chips of history wherever it can, because a step of -1/2 right after a cut
moves the very late tap of the next clock's first lane two chips back. It advances by up to 3 chips a clock for LFSR
codes and by up to 2 for Weil and memory codes, which the code-word limit of
"Start checks" guarantees with the half-chip step included. At a channel's
first clock the window holds two chips of history, placed there by the seek.

Epoch processing
----------------

The sync unit takes records in the order the correlator wrote them, one
channel at a time. It drops a record whose tag is stale. The rules below are
per channel and use only the records, so the model applies them record by
record.

Components and positions
~~~~~~~~~~~~~~~~~~~~~~~~

``MODE.PILOT`` marks a pilot component. ``SECONDARY.LENGTH`` Ns is the
secondary-code length in epochs (0 for none, up to 2,048),
``SYNC.BIT_LEN`` Nb the data-bit length in epochs (1 to 20) and
``SYNC.COH`` Nc the coherent interval in epochs (1 to 20). A data channel
with a secondary code has one data bit per secondary-code period, and Nb is
then ignored.

A channel is **aligned** once it knows where its bits or secondary-code
periods start. Its position counter ``pos`` then runs from 0 to Np - 1 and
wraps:

.. list-table::
   :header-rows: 1

   * - Channel
     - Aligned
     - Np
   * - Ns above 0 (pilot or data)
     - From the record at which secondary sync is applied
     - Ns
   * - Data, Ns = 0, Nb above 1
     - From the record at which bit sync is applied
     - Nb
   * - Data, Ns = 0, Nb = 1
     - From its first record
     - 1
   * - Pilot, Ns = 0
     - From its first record, with ``pos`` 0 there
     - Nc

Examples: C/A data has Ns = 0 and Nb = 20, GLONASS L1OF data Nb = 10 (one
meander half), B1I data Ns = 20 (NH20), E1B data Nb = 1, E1C pilot Ns = 25,
and the L1C and B1C pilots Ns = 1,800.

Once aligned, ``pos`` follows the epoch count: a record of epoch e has
``pos = (pos0 + e - e0) mod Np``, where pos0 and e0 belong to the first
aligned record. A record lost to a record overrun therefore does not shift
the positions. When the epoch of a taken record is not one above that of the
channel's previous taken record, the open interval, the open bit and the
sign window of the secondary search are discarded.

The sign of a record is 1 when its prompt I sum is negative and 0 otherwise.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

A data channel with Ns = 0 and Nb above 1 keeps a histogram of Nb 8-bit bins,
cleared at start. For every record e whose record e-1 was also taken, a sign
different from that of record e-1 increments bin ``e mod Nb``, saturating at
255. After each update that increments a bin, let b* be the lowest bin index
with the largest value and h2 the largest value among the other bins. Bit sync
is declared when ``h[b*]`` is at least ``SYNC.BIT_COUNT`` and ``h[b*] - h2``
is at least ``SYNC.BIT_MARGIN``. Bits then start at the epochs e with
``e mod Nb = b*``. The declaration is applied at the channel's next taken
record, of epoch e', which becomes the first aligned record with
``pos = (e' - b*) mod Nb``, and it sets the ``BIT_SYNC`` event. The histogram
stops.

Secondary-code synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel with Ns above 0 keeps the signs of its last W records, with
W = min(32, Ns), and counts the new signs since its last search. When W new
signs have arrived, at record e, sync hands a snapshot of the window and the
epoch e0 = e - W + 1 of its oldest sign to the background matcher and clears
the count. The matcher does not hold up the records of other channels.

For each code phase f (0 to Ns - 1) the matcher counts the mismatches
``m(f)``, the number of i from 0 to W - 1 for which sign i of the window
(i = 0 the oldest) differs from secondary chip ``(f + i) mod Ns``. The
inverted candidate of phase f has ``W - m(f)`` mismatches. Of the 2 Ns
candidates the one with the fewest mismatches is the best. Sync is found
when the best has at most E mismatches (``SECONDARY.ERRORS``) and every other
candidate has more than E + 2. A tie for the best therefore never syncs.

The result is applied when the channel's next record is taken (normally
epoch e + 1), never earlier or later, so the point of sync depends on the
records alone. Sync holds that record until the result is ready, which the
bounds make unreachable. When sync was found, that record, of epoch e', is
the first aligned record with ``pos = (f* + e' - e0) mod Ns``, where f* is
the best phase, the polarity ``pol`` is -1 for an inverted best and +1
otherwise, and the ``SEC_SYNC`` event is set. When sync was not found the
window keeps collecting, and the next search starts after W further signs.
Windows of successive searches do not overlap.

The matcher compares 8 phases a clock. A search of Ns phases takes at most
``ceil(Ns / 8) + 16`` cycles from its turn in the queue, and searches of
different channels are queued in arrival order. Note that the rule above
never finds sync when W is at most E + 2 (so never for Ns of 1 or 2),
because the inverted candidate of the best phase is then within E + 2
mismatches.

Bit sync and secondary sync stay in force until the channel is stopped, also
after a loss of lock.

Wipe-off, intervals and data bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each taken record is processed in this order:

#. An aligned channel with Ns above 0 multiplies all ten sums of the record by
   ``pol x (1 - 2 s(pos))``, s being the secondary code.
#. A channel that is not aligned passes the record on at once as a
   one-epoch interval.
#. An aligned channel adds the record to its open interval. The interval
   closes after the record when ``(pos + 1) mod Nc`` is 0 or ``pos`` is
   Np - 1, so intervals never cross a bit or a secondary-code period and the
   first one after alignment may be short. A closed interval is passed to the
   loops.
#. An aligned data channel adds the prompt I sum to its bit sum. At
   ``pos = Np - 1`` the bit is complete. A bit all of whose records were
   aligned records of this run is appended to the data word, 1 when the bit
   sum is negative and 0 otherwise, so a bit that began before alignment is
   dropped. A data channel with Nb = 1 and Ns = 0 makes one bit from
   every record.

Interval sums are the exact sums of the records' 22-bit sums, within 27 bits.
An interval carries the channel, the tag, its last epoch, its epoch count n
(1 to 20), the ten sums and the four-quadrant flag, set for a pilot that is
aligned.

Bits fill a 32-bit word from bit 0 upward. A full word goes to the data FIFO
with the channel, the tag and the epoch count of the last epoch of its last
bit. If the FIFO (32 entries) is full, the word is dropped,
``DATA_OVERFLOW`` counts it and ``IRQ_STATUS.DATA_OVERFLOW`` is set. A
partial word is lost when the channel stops. The polarity of the bits of a
data channel without a secondary code is the Costas loop's, which firmware
resolves from the message preamble.

Loops
-----

The loops unit takes intervals in arrival order, one at a time, drops those
with a stale tag and computes one update per interval. Every interval of a
channel uses the loop state left by that channel's previous interval. The
profile in use is the pull-in profile while the loop state is ``PULL_IN`` and
the tracking profile while it is ``TRACK``, both taken from the state before
the interval.

Vectoring CORDIC
~~~~~~~~~~~~~~~~

One CORDIC gives angles and magnitudes. For an input (x, y) of integers below
2^28 in magnitude:

#. If x and y are both 0, the angle and the magnitude are 0 and the steps
   below are skipped.
#. If x is negative, x and y are negated and h = 1, otherwise h = 0.
#. With m the larger of abs(x) and abs(y), k is the largest integer of at
   least 0 with ``m x 2^k`` below 2^29, and x and y are multiplied by 2^k.
   These are the normalized inputs ``xn`` and ``yn``.
#. z = 0. For i = 0 to 15: if y is at least 0, then
   ``(x, y, z) = (x + (y >>> i), y - (x >>> i), z + a(i))``, otherwise
   ``(x, y, z) = (x - (y >>> i), y + (x >>> i), z - a(i))``, all using the
   old x and y. ``a(i) = round(2^20 x atan(2^-i) / (2 pi))`` rounded to
   nearest.
#. The two-quadrant angle is ``theta2 = rshr(z, 4)``, and the four-quadrant
   angle is ``theta4 = ((theta2 + h x 2^15 + 2^15) mod 2^16) - 2^15``.
   Both are in units of 2^-16 cycle.
#. The magnitude is ``M = rshr(x, k)``, which is about 1.6468 times the
   input's length. The CORDIC gain is not removed because every use of M is a
   ratio or a comparison.

The table ``a(i)`` for i = 0 to 15 is 131,072, 77,376, 40,884, 20,753,
10,417, 5,213, 2,607, 1,304, 652, 326, 163, 81, 41, 20, 10, 5. Every
intermediate value fits in 34-bit two's complement. ``theta2`` lies within
about +-2^14.

Discriminators
~~~~~~~~~~~~~~

Let (Ix, Qx) be the interval sums of tap x and n the interval's epoch count.
The CORDIC runs on P, E and L, and on VE and VL for a BOC channel with bump
jumping on.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Unit
   * - Phase error ``ep``
     - ``theta4`` of P for an interval with the four-quadrant flag, otherwise
       ``theta2`` of P (Costas)
     - 2^-16 cycle
   * - Frequency error ``ef``
     - ``theta4(P) - theta4(P of the previous interval)``, wrapped into
       -2^15 to 2^15 - 1 when both intervals have the four-quadrant flag,
       otherwise wrapped into -2^14 to 2^14 - 1 (modulo 2^15). 0 when the
       previous interval is not usable.
     - 2^-16 cycle per interval
   * - Code error ``D``
     - ``(ME - ML) / (ME + ML)`` from the magnitudes of E and L, as
       ``sgn(ME - ML) x floor(abs(ME - ML) x 2^15 / (ME + ML))``, 0 when
       ``ME + ML`` is 0
     - 2^-15
   * - Lock value ``c``
     - ``sgn(a^2 - b^2) x floor(abs(a^2 - b^2) x 2^15 / (a^2 + b^2))`` with
       ``a = xn >>> 13`` and ``b = yn >>> 13`` from P's normalized inputs, 0
       when P is zero
     - 2^-15

The previous interval is usable when it belongs to the same run, its last
epoch is the epoch just before this interval's first, and its epoch count
equals n. The angle difference is atan2 of the cross and dot products of the
two prompt sums, taken from angles to avoid wide products. ``c`` is
``(I^2 - Q^2) / (I^2 + Q^2)`` of the prompt, which is cos 2 phi.

Both quotients come from one serial shift-and-subtract divider (16 quotient
bits); there is no divide operator.

Coefficients
~~~~~~~~~~~~

Each of the four profiles holds seven coefficients, each a 16-bit unsigned
mantissa m and a 6-bit shift s. The product of an error e and coefficient K
is

``mulk(e, K) = rshr(e x m x 2^32, s)``.

This is exact for s up to 32 and rounds half upward beyond. In words, K is
worth ``m x 2^-s`` units of the target per unit of the error.

.. list-table::
   :header-rows: 1

   * - Coefficient
     - Error
     - Use
   * - ``KP0``
     - ep
     - PLL, proportional
   * - ``KP1``
     - ep
     - PLL, into the frequency state, per epoch
   * - ``KP2``
     - ep
     - PLL, into the rate state, per epoch
   * - ``KF1``
     - ef
     - FLL, into the frequency state
   * - ``KF2``
     - ef
     - FLL, into the rate state
   * - ``KC0``
     - D
     - DLL, proportional
   * - ``KC1``
     - D
     - DLL, into the code state, per epoch

Carrier loop
~~~~~~~~~~~~

The carrier loop is a third-order PLL aided by a second-order FLL. Its state
is the frequency ``F1`` and the rate ``F2``, both signed, in units of 2^-32
carrier word (F2 per epoch), both 0 at start. With the interval's n, in this
order:

#. ``F2 = sat(F2 + n x mulk(ep, KP2) + mulk(ef, KF2))``
#. ``F1 = sat(F1 + n x F2 + n x mulk(ep, KP1) + mulk(ef, KF1))``, with the
   new F2
#. ``dW = rshr(F1 + mulk(ep, KP0), 32)``
#. the new carrier word is ``(CARR_WORD + dW) mod 2^32``

``sat`` clamps to -2^62 to 2^62 - 1. A profile with zero PLL coefficients
gives a pure FLL and one with zero FLL coefficients a pure PLL.

Firmware derives the coefficients from the usual loop parameters. With the
sample rate fs, the epoch duration Te and the words' scale ``S = 2^32 / fs``
(words per Hz), a PLL of natural frequency wp with the constants a3 and b3,
and an FLL of natural frequency wf with a2:

.. list-table::
   :header-rows: 1

   * - Coefficient
     - Value of ``m x 2^-s``
   * - ``KP0``
     - ``b3 wp S x 2^-16``
   * - ``KP1``
     - ``a3 wp^2 Te S x 2^-16``
   * - ``KP2``
     - ``wp^3 Te^2 S x 2^-16``
   * - ``KF1``
     - ``a2 wf S x 2^-16``
   * - ``KF2``
     - ``wf^2 Te S x 2^-16``
   * - ``KC0``
     - ``(1 - d1/16) 4 Bd Sc x 2^-15`` for a DLL bandwidth Bd, Sc = 2^32 / fs
       code words per chip a second
   * - ``KC1``
     - ``(1 - d1/16) wd^2 Te Sc x 2^-15`` for a second-order DLL of natural
       frequency wd (with KC0 then ``(1 - d1/16) 2 zeta wd Sc x 2^-15``)

The factor 2^-16 is the unit of ep and ef in cycles, and 2^-15 that of D.
For example a C/A pull-in profile at 20.46 Msps with a 15 Hz PLL (wp = 19.1,
b3 = 2.4) has ``KP0 = 2.4 x 19.1 x 209.9 / 65536 = 0.147``, that is
m = 38,491 and s = 18. Because Te, fs and d1 enter the coefficients, channels
that share a profile should share these too.

Code loop
~~~~~~~~~

The DLL is first order (``KC1`` = 0) or second order, and carrier-aided. Its
state ``C2`` is signed, in units of 2^-32 code word, 0 at start. With w0 the
start code word and kappa the channel's ``AID`` ratio (an unsigned value in
units of 2^-32, chip rate over carrier frequency, about 1/1,540 for L1):

#. ``C2 = sat(C2 + n x mulk(D, KC1))``
#. ``aid = rshr(dW x kappa, 32)``, with dW from the carrier loop
#. ``w = w0 + aid + rshr(C2 + mulk(D, KC0), 32)``
#. the new code word is w clamped to ``w0 - (w0 >> 10)`` and
   ``w0 + (w0 >> 10)``

For example ``AID`` = 2,788,940 (round(2^32 / 1,540)) for C/A.

Lock detectors
~~~~~~~~~~~~~~

The phase-lock value ``PL`` is signed, in units of 2^-15, 0 at start. For
every interval ``PL = PL + rshr(c - PL, LOCK_CFG.PL_SHIFT)``.

The C/N0 estimate is a narrowband-to-wideband power ratio over K =
``2^LOCK_CFG.CN0_LOG2`` intervals (K from 2 to 256, and 0 turns it off).
Over the intervals, using P's interval sums:

* ``SA`` sums ``abs(I)``, ``SQ`` sums ``Q x sgn(I)`` with sgn(0) = +1, and
  ``SW`` sums ``I^2 + Q^2``;
* an interval whose n differs from that of the intervals already summed
  first clears the sums, so every estimate uses one interval length.

After the K-th interval, with ``NB = SA^2 + SQ^2``, ``num = NB - SW`` and
``den = K x SW - NB``, the estimate is 0 when num is at most 0, 1,023 when
den is at most 0, and otherwise

::

   CN0 = clamp(rshr((lg(num) - lg(den)) x 24660, 16)
               + 240 - rshr(lg(n x Te) x 24660, 16), 0, 1023)

in units of 1/8 dB-Hz, with Te the channel's ``LOOP.EPOCH_MS``. The sums then
clear. ``lg(x)`` is 64 p + ``T(f)`` for an integer x of at least 1, where
p = floor(log2 x), f is the six bits below the leading one
(``floor(x x 2^6 / 2^p) - 64``) and ``T(f) = round(64 log2(1 + f/64))``. It
is the base-2 logarithm in units of 1/64, and the factor 24,660 / 2^16
converts it to 1/8 dB. For f = 0 to 63, ``T(f)`` is 0, 1, 3, 4, 6, 7, 8, 10,
11, 12, 13, 15, 16, 17, 18, 19, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32,
34, 35, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 47, 48, 49, 50, 51,
52, 52, 53, 54, 55, 56, 56, 57, 58, 59, 60, 60, 61, 62, 63, 63. The estimate
is valid from its first computation after start.

For example 32 intervals of 20 ms with a true C/N0 of 35 dB-Hz give about
num/den = 63 and ``CN0`` about 280 (35.0 dB-Hz).

Loop state
~~~~~~~~~~

A channel starts in ``PULL_IN``. After the lock detectors of an interval:

* in ``PULL_IN``, when ``PL`` is at least ``LOCK_THRESH.LOCK``, the state
  becomes ``TRACK``, the loss count clears and the ``PHASE_LOCK`` event is
  set;
* in ``TRACK``, an interval is weak when ``PL`` is below
  ``LOCK_THRESH.LOSS`` or a valid ``CN0`` is below ``CN0_THRESH``. A weak
  interval increments the loss count and any other clears it. When the count
  reaches ``LOCK_CFG.LOSS_COUNT`` (0 turns loss detection off) the state
  becomes ``PULL_IN``, the count clears and the ``LOSS_OF_LOCK`` event is
  set.

The new state selects the profile from the next interval on. The loop filter
states carry over unchanged.

Bump jumping
~~~~~~~~~~~~

A BOC channel with ``BUMP.COUNT`` above 0 counts, while its loop state
before the interval is ``TRACK``, the intervals with ``MVE > MP`` (cE) and
with ``MVL > MP`` (cL), and the intervals seen (cW). When cW reaches
``BUMP.WINDOW`` the update carries a step of +1 (toward VE) when cE is at
least ``BUMP.COUNT`` and above cL, a step of -1 when cL is at least
``BUMP.COUNT`` and above cE, and no step otherwise, and all three counts
clear. They also clear on entering ``TRACK``.

Loop updates
~~~~~~~~~~~~

Every interval yields one update: the channel, the tag, the target epoch
(the interval's last epoch + 2), the carrier word, the code word, the step,
and the loop state and ``CN0`` after the interval. The loops write it into
the channel's pending entry, which is held apart from the state that visits
fetch and write back.

At every cut, a valid pending entry of the current run is applied: the words
hold from the first sample of the new epoch, the step offsets that epoch's
start as in "Code NCO", and the entry becomes invalid. An update written in
the same cycle that a cut reads and clears the entry stays valid for the next
cut.

Because the record of epoch e is made at the cut of epoch e+1 and the loops
finish within the bound of "Bounds", an update from an interval that ends at
epoch e always takes effect at the cut of epoch e+2. The closed loop is
therefore exactly reproducible, and the model applies every update at its
target epoch.

A **loop overrun** is an update applied at a cut other than that of its
target epoch, or an update that replaces a pending entry that is still valid.
Either increments the channel's loop-overrun count and sets its
``LOOP_OVERRUN`` event and ``IRQ_STATUS.LOOP_OVERRUN``. A late update is still
applied, at the next cut.

A **record overrun** is a record written while the channel's previous record
has not been taken by sync. The new record is dropped, and the channel's
record-overrun count, its ``RECORD_OVERRUN`` event and
``IRQ_STATUS.RECORD_OVERRUN`` record it.

Measurements
------------

At a TIC each channel's measurement entry is rewritten. For a channel that
processes the first sample of the TIC block, at its sample index s, the entry
holds the state with which that sample is processed:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``VALID``
     - 1
   * - ``TIC_INDEX``
     - Low 8 bits of ``TIC_COUNT`` after this TIC
   * - ``LOOP_STATE``, ``CN0``
     - From the last update applied at or before sample s, ``PULL_IN`` and 0
       before the first
   * - ``EPOCH``, ``CHIP``, ``FRAC``
     - Epoch count e of sample s and ``X(s)`` as chip and fraction. When
       ``X(s)`` is negative (after a step of -1) they are given as
       e - 1 and ``X(s) + C x 2^32``.
   * - ``CARR_CYCLES``, ``CARR_PHASE``
     - Upper and lower halves of ``Phi(s)``
   * - ``CARR_WORD``, ``CODE_WORD``
     - ``omega(s)`` and ``w(s)``

For every other channel (not active, armed, or started later in the TIC
block) ``VALID`` becomes 0 and the other fields keep their values. Firmware
reads the entries after ``IRQ_STATUS.TIC`` and checks ``TIC_INDEX``, because
the next TIC overwrites them.

The replica's code phase at sample s, in chips from chip 0 of the epoch that
held the start sample, is ``EPOCH x C + (CHIP x 2^32 + FRAC) / 2^32``. A step
moves the replica, so it shows in this phase by its half chip.

Register map
------------

All registers are 32 bits. Reserved bits read as 0 and ignore writes. Writes
to read-write registers honor ``pstrb_i``. A write to a command register
(``CTRL``, ``CH_CMD``, ``TABLE_BUILD``) needs all four strobes and is refused
with ``ERR_FIELD`` otherwise. An access to an address not listed, or to the
window of a channel at or above ``NCH``, is refused with PSLVERR
(``ERR_UNMAPPED``) and reads 0. A write to a read-only register is refused with
``ERR_READ_ONLY`` and changes nothing. Every refused access sets ``ERR_CODE``
and ``IRQ_STATUS.ERROR``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D524A54
     - 
   * - 0x0004
     - ``BUILD``
     - RO
     - [7:0] NCH, [15:8] NL, [23:16] memory-code slots (16), [31:24]
       secondary slots (8)
     - 
   * - 0x0008
     - ``CTRL``
     - WO, reads 0
     - [0] DATA_POP
     - 
   * - 0x000C
     - ``CH_CMD``
     - WO, reads 0
     - [7:0] channel, [8] START, [9] STOP
     - 
   * - 0x0010
     - ``STATUS``
     - RO
     - [5:0] data FIFO level, [8] table 0 building, [9] table 1 building,
       [10] table 0 valid, [11] table 1 valid, [12] any channel active,
       [13] seek busy
     - 0
   * - 0x0014
     - ``IRQ_STATUS``
     - RW1C, bit 2 RO
     - [0] TIC, [1] DATA, [2] CHANNEL, [3] ERROR, [4] RECORD_OVERRUN,
       [5] LOOP_OVERRUN, [6] DATA_OVERFLOW, [7] SAMPLE_OVERRUN
     - 0
   * - 0x0018
     - ``IRQ_ENABLE``
     - RW
     - [7:0] enables of the ``IRQ_STATUS`` bits
     - 0
   * - 0x001C
     - ``ERR_CODE``
     - RO
     - [3:0] reason of the last refused access
     - 0
   * - 0x0020
     - ``RATE``
     - RW
     - [1:0] sample rate, see "Rate and blocks"
     - 0
   * - 0x0024
     - ``SAMPLE_COUNT``
     - RO
     - Sample counter
     - 0
   * - 0x0028
     - ``BLOCK_COUNT``
     - RO
     - Completed blocks
     - 0
   * - 0x002C
     - ``TIC_PERIOD``
     - RW
     - [23:0] T in blocks, 0 off
     - 0
   * - 0x0030
     - ``TIC_COUNT``
     - RO
     - TICs since reset
     - 0
   * - 0x0034
     - ``TIC_SAMPLE``
     - RO
     - Sample index of the last TIC block's first sample
     - 0
   * - 0x0038
     - ``EVENT_MASK``
     - RW
     - [7:0] channel event bits that count in ``CH_EVENT_SUM``
     - 0
   * - 0x003C
     - ``CH_EVENT_SUM0``
     - RO
     - Bit c: channel c has an event under ``EVENT_MASK`` (c = 0 to 31)
     - 0
   * - 0x0040
     - ``CH_EVENT_SUM1``
     - RO
     - The same for channels 32 to 63
     - 0
   * - 0x0044
     - ``CH_ACTIVE0``
     - RO
     - Bit c: channel c is active (c = 0 to 31)
     - 0
   * - 0x0048
     - ``CH_ACTIVE1``
     - RO
     - The same for channels 32 to 63
     - 0
   * - 0x004C
     - ``DATA_OVERFLOW``
     - RO
     - [15:0] dropped data words, saturating
     - 0
   * - 0x0050
     - ``VISIT_MAX``
     - RW, any write clears
     - [11:0] largest cycle count from a boundary to the end of that
       block's last visit
     - 0
   * - 0x0054
     - ``UPDATE_MAX``
     - RW, any write clears
     - [19:0] largest cycle count from a record's write to its update's
       write
     - 0
   * - 0x0058
     - ``LOCK_CFG``
     - RW
     - [3:0] PL_SHIFT (0 to 15), [7:4] CN0_LOG2 (0, or 1 to 8), [15:8]
       LOSS_COUNT
     - 0
   * - 0x005C
     - ``LOCK_THRESH``
     - RW
     - [15:0] LOCK, [31:16] LOSS, both two's complement in units of 2^-15
     - 0
   * - 0x0060
     - ``CN0_THRESH``
     - RW
     - [9:0] loss threshold in 1/8 dB-Hz
     - 0
   * - 0x0070
     - ``TABLE_BUILD``
     - WO, reads 0
     - [13:0] prime, [16] table
     - 
   * - 0x0074
     - ``TABLE0``
     - RO
     - [13:0] prime, [30] building, [31] valid
     - 0
   * - 0x0078
     - ``TABLE1``
     - RO
     - The same for table 1
     - 0
   * - 0x0080
     - ``DATA_INFO``
     - RO
     - [7:0] channel, [9:8] run tag, [31] word present
     - 0
   * - 0x0084
     - ``DATA_EPOCH``
     - RO
     - Epoch count of the last epoch of the word's last bit
     - 0
   * - 0x0088
     - ``DATA_WORD``
     - RO
     - Data bits, the first in bit 0
     - 0
   * - 0x0100 + 32p + 4j
     - ``PROFILEp_Kj``
     - RW
     - [15:0] mantissa, [21:16] shift; p = 0 to 3, j = 0 to 6 for
       ``KP0``, ``KP1``, ``KP2``, ``KF1``, ``KF2``, ``KC0``, ``KC1``
     - 0
   * - 0x2000 + 128c
     - Channel c configuration
     - RW
     - See "Channel configuration"
     - not reset
   * - 0x4000 + 128c
     - Channel c status and measurement
     - RO, ``CH_EVENTS`` RW1C
     - See "Channel status"
     - 
   * - 0x8000 + 512s + 4i
     - ``MEMCODE[s][i]``
     - RW
     - Chips 32i to 32i + 31 of memory-code slot s (s = 0 to 15, i = 0 to
       127)
     - not reset
   * - 0xA000 + 256s + 4i
     - ``SECCODE[s][i]``
     - RW
     - Chips 32i to 32i + 31 of secondary slot s (s = 0 to 7, i = 0 to 63)
     - not reset
   * - 0xC000 + 2048t + 4i
     - ``RESIDUE[t][i]``
     - RO
     - Entries 32i to 32i + 31 of residue table t (t = 0, 1, i = 0 to 511)
     - not reset

``CTRL`` and ``CH_CMD`` take exactly one command bit per write. A write with
no bit or more than one bit set is refused with ``ERR_FIELD``, and so is a
``CH_CMD`` whose channel is at or above ``NCH``. ``CTRL.DATA_POP`` removes
the oldest data word and is refused with ``ERR_DATA_EMPTY`` when there is
none. ``DATA_INFO``, ``DATA_EPOCH`` and ``DATA_WORD`` show the oldest word and
read 0 when the FIFO is empty.

``RATE``, ``LOCK_CFG``, ``LOCK_THRESH``, ``CN0_THRESH`` and the profiles can
be written only while no channel is active, and a write at any other time is
refused with ``ERR_BUSY``. A ``RATE`` value of 3, or one whose P exceeds
``NL``, and a ``LOCK_CFG.CN0_LOG2`` above 8 are refused with ``ERR_FIELD``.
A write that is refused for both reasons reports ``ERR_BUSY``.
``TIC_PERIOD``, ``EVENT_MASK`` and ``IRQ_ENABLE`` can be written at any
time.

A ``TABLE_BUILD`` write is refused with ``ERR_FIELD`` for a prime field below
3 or even, with ``ERR_SLOT_USED`` while the table is in use and with
``ERR_TABLE_BUSY`` while that table builds. ``RESIDUE`` reads of a table that
builds are refused with ``ERR_TABLE_BUSY``.

``ERR_CODE`` values: 0 none, 1 invalid field, 2 busy, 3 invalid
configuration, 4 slot in use, 5 table building, 6 table invalid, 7
unmapped, 8 read-only, 9 data FIFO empty.

Channel configuration
~~~~~~~~~~~~~~~~~~~~~

Offsets within the channel's 128-byte window at 0x2000 + 128c. Every field
reads back as written. The window is RAM and is not reset. Writes while the
channel is active are refused with ``ERR_BUSY``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``MODE``
     - [1:0] SOURCE (0 LFSR, 1 Weil, 2 memory), [2] BOC, [3] PILOT, [4]
       TRUNCATE (Weil truncation mode), [5] TABLE, [11:8] MEM_SLOT, [14:12]
       SEC_SLOT
   * - 0x04
     - ``CODE_LEN``
     - [13:0] C
   * - 0x08
     - ``LFSR_A0``
     - [13:0] taps, [29:16] initial state
   * - 0x0C
     - ``LFSR_A1``
     - [13:0] output mask, [29:16] short-cycle count
   * - 0x10
     - ``LFSR_B0``
     - [13:0] taps, [29:16] initial state
   * - 0x14
     - ``LFSR_B1``
     - [13:0] output mask, [29:16] short-cycle count
   * - 0x18
     - ``WEIL``
     - [13:0] index w, [29:16] insertion index or truncation start p
   * - 0x1C
     - ``SECONDARY``
     - [11:0] LENGTH Ns, [20:16] ERRORS E
   * - 0x20
     - ``SYNC``
     - [4:0] BIT_LEN Nb, [12:8] COH Nc, [23:16] BIT_COUNT, [31:24]
       BIT_MARGIN
   * - 0x24
     - ``TAPS``
     - [4:0] NEAR d1, [12:8] FAR d2, both in 1/16 chip
   * - 0x28
     - ``LOOP``
     - [1:0] PULL_IN profile, [5:4] TRACK profile, [12:8] EPOCH_MS Te
   * - 0x2C
     - ``BUMP``
     - [7:0] WINDOW, [15:8] COUNT
   * - 0x30
     - ``AID``
     - [23:0] kappa, units of 2^-32
   * - 0x34
     - ``CARR_WORD``
     - Start carrier word, two's complement
   * - 0x38
     - ``CODE_WORD``
     - Start code word, fraction bits 31:0
   * - 0x3C
     - ``CODE_WORD_INT``
     - [0] start code word, bit 32
   * - 0x40
     - ``START_CHIP``
     - [13:0] start chip
   * - 0x44
     - ``START_FRAC``
     - Start chip fraction
   * - 0x48
     - ``START_SAMPLE``
     - Sample index of the start

Start checks
~~~~~~~~~~~~

A ``CH_CMD`` start is refused, in this order, with ``ERR_BUSY`` when the
channel is active, with ``ERR_TABLE_BUSY`` or ``ERR_TABLE_INVALID`` when a
Weil channel's table builds or is invalid, and with ``ERR_CONFIG`` when any
of these fails:

* ``SOURCE`` below 3;
* C from 128 to 16,383, and at most 4,096 for a memory code;
* for a Weil code, w below the table's prime and p from 1 to the prime;
* ``START_CHIP`` below C;
* the code word w0 above 0 and ``P x (w0 + (w0 >> 10))`` at most
  ``5 x 2^31`` (2.5 chips a clock) for an LFSR code and ``3 x 2^31``
  (1.5 chips a clock) for the others;
* d1 from 1 to 8 and d2 from d1 to 16;
* Ns at most 2,048, and E at most 31;
* Nb and Nc from 1 to 20, and Te from 1 to 31;
* for a BOC channel with ``BUMP.COUNT`` above 0, ``BUMP.WINDOW`` at least
  ``BUMP.COUNT``.

The code-word limit leaves room for the loops' clamp, the code Doppler of the
LEO zone and a half-chip step within what the code generator advances in a
clock. GPS C/A at 20.46 Msps has w0 = 0.05 chip a sample and P w0 = 1.0, and
B1I has P w0 = 2.0.

Channel status
~~~~~~~~~~~~~~

Offsets within the channel's 128-byte window at 0x4000 + 128c. Writes are
refused with ``ERR_READ_ONLY``, except to ``CH_EVENTS``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``CH_STATUS``
     - RO
     - [1:0] channel state, [3:2] run tag, [4] loop state (1 ``TRACK``), [5]
       bit sync, [6] secondary sync, [7] inverted polarity
   * - 0x04
     - ``CH_EVENTS``
     - RW1C
     - [0] START_LATE, [1] BIT_SYNC, [2] SEC_SYNC, [3] PHASE_LOCK, [4]
       LOSS_OF_LOCK, [5] RECORD_OVERRUN, [6] LOOP_OVERRUN, [7] STOPPED
   * - 0x08
     - ``CH_LOCK``
     - RO
     - [16:0] ``PL``, two's complement
   * - 0x0C
     - ``CH_CN0``
     - RO
     - [9:0] ``CN0``, [31] valid
   * - 0x10
     - ``CH_OVERRUNS``
     - RO
     - [7:0] record overruns, [15:8] loop overruns, both saturating
   * - 0x20
     - ``MEAS_INFO``
     - RO
     - [0] VALID, [1] LOOP_STATE, [15:8] TIC_INDEX, [25:16] CN0
   * - 0x24
     - ``MEAS_EPOCH``
     - RO
     - Epoch count
   * - 0x28
     - ``MEAS_CHIP``
     - RO
     - [13:0] chip
   * - 0x2C
     - ``MEAS_FRAC``
     - RO
     - Chip fraction
   * - 0x30
     - ``MEAS_CARR_CYCLES``
     - RO
     - Whole carrier cycles
   * - 0x34
     - ``MEAS_CARR_PHASE``
     - RO
     - Carrier phase
   * - 0x38
     - ``MEAS_CARR_WORD``
     - RO
     - Carrier word
   * - 0x3C
     - ``MEAS_CODE_WORD``
     - RO
     - Code word, bits 31:0
   * - 0x40
     - ``MEAS_CODE_WORD_INT``
     - RO
     - [0] code word, bit 32

``CH_STATUS``, ``CH_EVENTS``, ``CH_LOCK``, ``CH_CN0`` and ``CH_OVERRUNS``
show the loops' and sync's current values, which run ahead of the samples by
up to the bound on an item's time in flight. The measurement words are
sample-exact. Status fields other than the channel state and run tag clear at
start. Reset clears every channel's status fields.

Wait states
~~~~~~~~~~~

Global registers and ``CH_EVENTS`` complete without wait states, except an
accepted ``TABLE_BUILD`` write, which takes two. Accesses to
the configuration, status and code windows go to RAMs that the visits and the
code generator use first, so they hold ``pready_o`` low until the RAM has a
free cycle. A ``CH_CMD`` start reads the configuration for its checks. Every
access completes within 128 cycles.

Events and interrupt
--------------------

A channel event bit is set by the channel's own condition as described above
and cleared by writing 1 to it in ``CH_EVENTS``, or by the channel's next
start. Bit c of ``CH_EVENT_SUM0`` or ``CH_EVENT_SUM1`` is 1 when channel c has
an event bit set whose ``EVENT_MASK`` bit is set, and ``IRQ_STATUS.CHANNEL``
is 1 when any summary bit is 1. It is read-only and clears with the events.

The other ``IRQ_STATUS`` bits are set by their condition and cleared by
writing 1: ``TIC`` at each TIC, ``DATA`` whenever a word enters the data FIFO,
``ERROR`` at a refused access, ``RECORD_OVERRUN`` and ``LOOP_OVERRUN`` with
the channel events of the same name, ``DATA_OVERFLOW`` at a dropped data word
and ``SAMPLE_OVERRUN`` at a sample-buffer overrun. A condition in the same
cycle as a write of 1 to its bit leaves the bit set. ``irq_o`` is the OR of
the ``IRQ_STATUS`` bits whose enable is set, one cycle after they change.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB access to a channel RAM or code RAM in a cycle a visit, the code
       generator or a build uses it
     - The access waits with ``pready_o`` low, the visit never waits
   * - Configuration write to an active channel
     - Refused, ``ERR_BUSY``, configuration unchanged
   * - Start of an active channel, including a stopping one
     - Refused, ``ERR_BUSY``
   * - Stop of an armed channel
     - The channel is stopped at once and its seek dropped
   * - Stop of an armed channel completing in the cycle of the boundary that
       starts it
     - The channel starts at that boundary and the stop is seen at the next,
       so it is visited in exactly one block
   * - Start, or stop of a running channel, whose access completes in a
       boundary cycle
     - Seen at the next boundary
   * - Sample strobe in the cycle a ``RATE`` or ``TIC_PERIOD`` write
       completes
     - Counted under the old setting; the next strobe is the first under the
       new one
   * - Start sample already passed, or seek not done in the start block
     - ``START_LATE`` at the boundary, channel stopped
   * - Loop write to a pending entry in the cycle a cut reads and clears it
     - The write wins and is applied at the next cut (a loop overrun when
       its target was this cut)
   * - Loop write to a pending entry that is still valid
     - Replaces it, loop overrun counted
   * - Record written while the channel's previous record is untaken
     - New record dropped, record overrun counted
   * - Item (record, interval, search result, update) of an old run
     - Dropped by its tag
   * - Stop and a pending update of the same channel
     - The channel is not visited again, so the update is never applied
   * - TIC block in which channels cut
     - Each measurement is the state for the block's first sample, before or
       after the cut exactly as the cut falls relative to that sample
   * - TIC block that is also a channel's start block
     - ``VALID`` 1 only when the start sample is the block's first sample
   * - Stop seen at a TIC block's boundary
     - The channel is not visited in that block, so ``VALID`` becomes 0
   * - Secondary search result and the channel's next record
     - Applied at that record; the record waits if the result is not ready
   * - Snapshot of a channel whose previous search has not ended
     - Unreachable within the bounds, because a window needs W new records.
       The newer window is searched and the older result is dropped
   * - Data word with the FIFO full
     - Dropped and counted
   * - Data word pushed in the cycle of a ``DATA_POP``
     - Both happen, except that a pop of an empty FIFO is refused
       (``ERR_DATA_EMPTY``) and the new word is kept
   * - Write to a slot or table in use, or a build of a table in use
     - Refused, ``ERR_SLOT_USED``
   * - Start of a Weil channel whose table builds or is invalid
     - Refused, ``ERR_TABLE_BUSY`` or ``ERR_TABLE_INVALID``
   * - ``RATE``, lock or profile write with a channel active
     - Refused, ``ERR_BUSY``
   * - Write of 1 to an ``IRQ_STATUS`` or ``CH_EVENTS`` bit in the cycle its
       condition sets it
     - The bit stays set
   * - Sample strobe during reset
     - Ignored, not counted

Bounds
------

.. list-table::
   :header-rows: 1

   * - Bound
     - Value
   * - Visit
     - 33 cycles, 34 with a cut
   * - Visits of one block, from its boundary to the end of its last visit
     - At most 34 cycles per listed channel plus 16, that is 2,192 cycles
       (83% of a block) with 64 channels, when the visits of the block before
       ended at least 20 cycles before the boundary (strobes R cycles apart
       leave at least 448)
   * - Record written to its update written (``UPDATE_MAX``)
     - At most 16,384 cycles with every channel running
   * - Secondary search, from the snapshot to the result
     - At most 17,408 cycles (64 queued searches of 2,048 phases)
   * - An item's time in flight, from its record to its update or search
       result
     - At most 20,000 cycles
   * - Seek
     - C + 64 cycles for an LFSR code, 64 otherwise, one at a time
   * - APB access
     - 128 cycles
   * - Residue-table build
     - 1,024 + (Np - 1)/2 + 32 cycles

The e+2 rule holds whenever an epoch lasts at least 20,460 cycles (0.25 ms),
which every listed signal does (1 ms or more). Shorter code periods can meet
loop and record overruns, which are then reported.

The visits of block k must end before block k+1 is complete, which the
visit bound guarantees for strobes R cycles apart, and an assertion checks it
in every test that keeps that rule. If they have not (which needs strobes
closer than R cycles), the engine sets
``IRQ_STATUS.SAMPLE_OVERRUN``, stops every active channel at once with its
``STOPPED`` event, and skips the visits whose command has not yet gone out.
The visits already commanded (at most two) run to their end on samples that
the next block may already have overwritten. Their channels are stopped, so
none of their updates is applied.

Internal interfaces
-------------------

This part is for the designers. Every transfer between units is a valid and
ready handshake carrying a packed struct from ``mrj_trk_pkg``, except the lane
stream inside a visit and the strobes that time it (lane-word reads, state
access, cut clock), which cannot stall, and the sequencer's inputs and
outputs other than the visit command, which it takes or gives in the cycle
they come. Every unit has ``clk_i`` and ``rst_ni`` (the synchronized reset).

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Payload
     - Meaning
   * - input
     - seq
     - ``trk_block_t``
     - A block is complete: first sample index, TIC flag and buffer bank
   * - input
     - seq
     - ``trk_block_open_t``
     - First sample index of the block in progress, valid from the cycle after
       the block's first strobe until its boundary and cleared by a ``RATE``
       write
   * - ctrl
     - seq
     - ``trk_start_t``, stop channel
     - An accepted start or stop, seen at the next boundary when it comes in
       a boundary cycle
   * - codegen
     - seq
     - ``trk_seek_done_t``
     - A channel's seek is done, dropped when the tag is stale
   * - seq
     - codegen, corr
     - ``trk_visit_t``
     - One a visit, in visit order, both units take it in the same cycle
   * - seq
     - codegen, corr
     - ``trk_state_access_t``
     - Fetch of the channel's state with its visit command, 12 cycles before
       the visit's first clock (``VisitLead``), and write-back 6 cycles after
       its last clock (``WriteBackDelay``)
   * - seq
     - input
     - ``trk_lane_read_t``
     - One lane-word read a clock, two cycles ahead of the word
   * - input
     - corr
     - ``trk_lane_word_t``
     - P samples a clock for the current visit
   * - corr
     - input, seq
     - cut clock
     - The cycle after a visit's last word in which the lanes take the
       samples held at a cut. The input holds its word and the sequencer its
       schedule for that cycle.
   * - seq
     - ctrl
     - channel states and tags, ``START_LATE`` and ``STOPPED`` pulses,
       ``trk_block_done_t``, overrun pulse
     - Status, events, TIC completion and ``SAMPLE_OVERRUN``
   * - codegen
     - corr
     - chip window
     - 7 chips a clock, aligned with the lane samples
   * - corr
     - sync
     - ``trk_record_t``
     - Written into the record RAM, channel number into the epoch queue
   * - sync
     - loops
     - ``trk_interval_t``
     - One a closed interval
   * - loops
     - corr
     - ``trk_update_t``
     - Write of the pending entry
   * - corr
     - ctrl
     - ``trk_meas_t``
     - Written into the measurement RAM during a TIC block's visits
   * - sync
     - ctrl
     - ``trk_data_word_t``
     - Push into the data FIFO
   * - ctrl
     - codegen, corr, sync, loops
     - ``trk_chan_start_t``
     - An accepted start with the channel's new tag and whole configuration,
       one handshake for each unit. Each unit keeps the fields it needs in
       its own channel state and clears that state. The start access waits
       until all four have taken it, and seq sees the start afterwards.
   * - ctrl
     - loops
     - profiles, lock settings
     - Register values, written only while no channel is active
   * - ctrl
     - corr, loops
     - cycle count
     - Free-running 20-bit count. Corr stamps each record with it, and
       loops report the cycles from a record's stamp to its update's write
       for ``UPDATE_MAX``.
   * - corr, sync, loops
     - ctrl
     - ``trk_corr_status_t``, ``trk_sync_status_t``, ``trk_loop_status_t``
     - Status fields and events of a channel, dropped by ctrl when the tag
       is stale
   * - ctrl
     - codegen, sync
     - ``trk_code_access_t``
     - APB word access to the memory-code and residue RAMs (codegen) or the
       secondary-code RAM (sync), read data returned with its own strobe
   * - ctrl
     - codegen
     - ``trk_table_build_t``
     - An accepted table build; codegen reports each table's
       ``trk_table_status_t``

The visit command carries ``first`` on a channel's first visit of a run (the
units take the start values instead of the fetched state), ``first_sample``
(the position of the start sample in that block, 0 otherwise), ``tic`` in a
TIC block and ``last`` on the block's last visit.

The top level names the transfers that the top-level testbench observes.
A transfer takes place at a rising edge where its valid (and its ready, where
it has one) is high.

.. list-table::
   :header-rows: 1

   * - Signals in ``mrj_trk_top``
     - Transfer
   * - ``record_valid``, ``record_ready``, ``record``
     - Epoch record from corr to sync
   * - ``interval_valid``, ``interval_ready``, ``interval``
     - Interval from sync to loops
   * - ``update_valid``, ``update_ready``, ``update``
     - Loop update from loops to corr
   * - ``data_valid``, ``data_word``
     - Data word from sync to the data FIFO, also when the FIFO is full
   * - ``meas_valid``, ``meas_channel``, ``meas``
     - Measurement entry from corr to ctrl (``VALID`` and ``TIC_INDEX`` are
       filled in by ctrl)
   * - ``visit_valid``, ``visit_ready``, ``visit``
     - Visit command from seq
   * - ``block_done_valid``, ``block_done``
     - End of a block's visits
