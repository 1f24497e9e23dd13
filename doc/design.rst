Marjoram-ACQ design
===================

The engine stores one capture of 2-bit I/Q samples and then searches it, one
satellite per job, by short-time correlation followed by an FFT over the
segment sums. This is the method of "VLSI Architecture of a Multi-Constellation
GNSS Acquisition Engine" (Yang, Ba, Chen, 2018), Section II. Like that engine
we play the stored samples back at the clock rate rather than the sample rate
(the IF playback of the same section), so one 81.84 MHz clock correlates up to
256 half-chip phases at once over samples that arrived at 2 to 20 Msps.

What is visible at the ports and registers, and the bit-true arithmetic, are
defined in the interface specification and not repeated here. Its section
titles are given in quotes.

Block diagram
-------------

Six datapath units sit behind one control unit. The front end (capture,
wipe-off, code generator and the correlator array) turns a window of the
capture into L coherent sums per branch. The back end (the correlator's reader,
the FFT and the noncoherent stage) turns those sums into power cells, peaks and
a decision.

::

   sample_i
      |
      v
   capture --rep--> wipeoff --mix--> corr --dump--> banks
                       |              ^               |
                       | step         | replica       v
                       v              |            reader --> fft --> noncoh
                    codegen ----------+                                  |
                                                                  result |
   APB <---> mrj_ctrl <--------------------------------------------------+

The control unit also sends commands that the figure leaves out: pass commands
to the four front-end units, slot commands to the reader and block commands to
the noncoherent stage. Every transfer between units is a valid and ready
handshake except the replay stream (``rep``, ``mix``, ``step`` and
``replica``), which cannot stall once a segment has started. The signals are
listed in "Internal interfaces". ``mrj_top`` only wires the units, synchronizes
the reset and ANDs the idle flags into ``units_idle``.

How a job runs
--------------

A job waits in the queue RAM until no job runs, no capture or code-memory
access is in progress, and the result FIFO has a free entry. The sequencer then
reads the head's eight queue words into the descriptor register, which drives
``job_i`` of all units, checks the capture and the window end against
``CAP_COUNT``, and pulses ``job_start``. A job that fails the check writes its
result at once and does not reach the units.

From there the sequencer walks group, point, SCPC half and repeat, as in
"Loops". For each pass it issues three commands in the same cycle:

* a pass command (``pass_cmd_t``) to capture, wipe-off, code generator and
  correlator, taken in the cycle all four are ready
* a slot command into a two-entry FIFO for the reader
* a block command into a two-entry FIFO for the noncoherent stage

A pass is issued only when both FIFOs have room, so the back end sees the
passes in the order the front end ran them and needs no reordering. The pass
command carries ``seek`` on the first pass of a group and ``first_window`` when
the repeat is 0. With SCPC the first half uses the sine replica and the second
the cosine replica, and both halves accumulate into the same cells. This is the
sub-carrier phase cancellation of "A Flexible GNSS Receiver On Board Satellite
Navigation" (Dion, Boutillon, Calmettes, Liegon), Section II.B.

For example, a job with C = 1,023, 2,046 phases, 42 points, S = 32 and N = 64,
no SCPC and R = 1 runs 8 groups of 42 blocks, that is 336 passes and 8 seeks.
The 84 kHz Doppler zone of a LEO mission, from the same paper's Section II.B,
takes 42 tiled points of 2 kHz, and each group adds its two guard points.

The front end is ready for the next pass as soon as the last dump of the
current one is written, so it runs one pass ahead of the back end. With L of 32
or less the banks hold two slots, and pass p+1 is replayed into one slot while
the reader streams pass p from the other to the FFT. With L above 32 there is
one slot, and the correlator's claim waits until the reader releases it,
although the code generator's restore and prefill still overlap the FFT. The
job ends when the noncoherent stage hands its result to the sequencer.

Capture
-------

``mrj_capture`` counts the sample strobes and, during a capture, packs eight
samples into a 32-bit gather register (sample n in nibble n mod 8). A full
word, or the last partial word with its upper nibbles cleared, is written to
the 8,192 x 32 buffer at word n div 8. The capture is valid once that last
write is done.

Replay serves one pass at a time. On a pass command it loads the window start
and waits for ``line_ready`` from the code generator and ``acc_ready`` from the
correlator. It then issues one sample a clock for M samples, holds after the
sample marked ``seg_last`` until ``dump_done``, and repeats this L times. A
word is read only when the replay enters it or at the first sample of the pass,
which may start mid-word. The macro output is registered, and a second register
keeps the word for its later samples, so a sample leaves in ``rep`` three
cycles after its read. A capture and a job do not run together, so writes and
replay reads share the single port without arbitration.

Wipe-off
--------

``mrj_wipeoff`` holds the carrier and code NCOs. For each valid ``rep`` it
looks up the sector of the carrier phase, forms ``Im`` and ``Qm`` exactly in
5 bits and registers them into ``mix``, which is zero when no sample is valid.
In the same cycle it registers the code NCO step (0 to 3 quarter-chips) into
``step``. A pass with ``first_window`` loads the point's words and clears both
phases. Later windows of the same half carry on where the previous window
stopped, because their samples follow each other in the capture.

Code generator
--------------

``mrj_codegen`` produces at most one chip a clock from one of three sources,
applies the sub-carrier and feeds the quarter-chip shift line whose even stages
are the branch replicas.

Code sources
~~~~~~~~~~~~

LFSR codes come from two ``mrj_codegen_lfsr`` instances, each a 14-stage
Fibonacci register with its own chip counter for the short-cycle reload. Both
reload at the last chip of the code. The memory code sits in a 256 x 16 RAM
(``mrj_codegen_memcode``), read through one table stream with the code length
as both table limit and period.

Weil codes read the Legendre sequence from a 16,384-bit residue table, a
1,024 x 16 bit-masked RAM in ``mrj_codegen_residue``. At the start of a Weil
job whose prime differs from the table's, or whose table is invalid, the
builder clears all 1,024 words and then marks ``x^2 mod Np`` for x = 1 to
(Np - 1)/2, one masked write a clock, without squaring anything. The square
steps by 2x + 1 and one conditional subtraction of Np brings it back below Np.
This is the incremental recurrence of the Legendre sequence generator in "VLSI
Architecture of a Multi-Constellation GNSS Acquisition Engine", Section III.
Unlike that generator we store the marks, so two streams can read the sequence
at independent offsets. The generator is not ready for a pass while a build
runs, and the table's prime is recorded only when the build completes.

A Weil chip is ``T(a) xor T(b)`` with b = a + w modulo Np. Two instances of
``mrj_codegen_stream`` walk a and b. Each fetches 16-bit words into a 32-entry
ring, requesting a word while at most 16 entries are held or in flight, and
cuts a fetch at the end of the word, of the table (where the index wraps to 0)
or of the code period (where it jumps back to its start index). The streams
share the table's port round-robin, and a build goes first. In insertion mode a
registered flag marks the seven inserted chips, which come from a constant and
pop nothing from the streams. The start indices, (p - 1) mod Np for truncation
and w mod Np, come from two serial remainder units that run for 15 cycles after
the job start. The streams cannot keep up with three quarter-chips a sample on
Weil codes of fewer than 4 chips, so the push refuses those.

APB windows on both RAMs go through ``mrj_codegen_window``, which splits each
32-bit access into two 16-bit beats and takes the cycles the streams and the
builder leave free.

Seek, save and restore
~~~~~~~~~~~~~~~~~~~~~~

On a pass with ``seek`` the generator restarts at chip 0 and advances one chip
a clock to chip ``hb div 2``, hb being the group's first phase. Only its
counters and LFSRs move, not the streams. It then saves its position (chip
index, both stream indices, the count left in the period, the insertion flag,
both LFSR states and counts) in ``saved_q``. Each pass with ``first_window``,
that is the first window of each half of each point in the group, restores that
state, so the seek runs once per group.

Prefill and the shift line
~~~~~~~~~~~~~~~~~~~~~~~~~~

After a restore the generator empties the feed of the line, sets the starting
quarter to 2 (hb mod 2) and shifts 2 NB quarters in, three a clock once the
feed is full. In the product build that is a little over 170 clocks. Stage j
then holds quarter ``2 hb + j``, and branch k, which taps stage 2k, sees
half-chip phase hb + k. ``line_ready`` rises and replay may start. During
replay the line shifts by ``step`` at the end of the sample's ``mix`` cycle, so
sample s meets the line as it stood after the steps of samples 0 to s-1.

``mrj_codegen_line`` has two parts. The line is 2 NB flip-flops with a 0 to 3
stage shift and nothing else, because it counts against the array's flip-flop
budget. The feed holds the chip of the next quarter and one chip of look-ahead,
expands them through the BOC pattern into eight quarters and appends up to
three of them. It takes a chip whenever the look-ahead is empty or a chip
boundary is crossed, so one chip a clock from the source covers three quarters
a clock. The feed's six flip-flops sit outside the array.

Correlator
----------

Branches and grouped dump
~~~~~~~~~~~~~~~~~~~~~~~~~

A branch (``mrj_corr_branch``) is two 17-bit accumulators, 34 flip-flops. Each
has one adder, which negates the mixed sample by inversion and carry-in when
the replica bit is set, and one two-input mux per bit that selects the chain
input during a dump. No hold mux is needed, because ``mix`` is zero when no
sample is valid. With its two line stages a branch uses 36 flip-flops, the
specification's limit, so no pipeline register can go inside the array and the
broadcast of ``mix`` and of the shift count closes timing with buffer trees.

The NB branches form 8 lanes of NB/8 rows, branch j in lane j mod 8 and row
j div 8. After the last sample of a segment, ``mrj_corr_dump`` shifts the chain
one row a cycle toward row 0, with zeros entering at the far row. Row 0 is
requantized (``mrj_corr_requant``, 16 instances) into a stage register, and in
the next cycle the eight lane entries are written to the eight banks, with
entry (j, i) going to bank (j + i) mod 8. After NB/8 shifts the accumulators
hold zeros, so no clear is needed, and ``dump_done`` pulses. The whole dump
stalls in any cycle the reader uses the banks. A job start or an abort runs the
same shifts with writes off, which flushes partial sums. Each requantizer also
flags a clamp. One flag a lane is staged with the lane's entry, and a sticky
flag outside the array (``sat_o``) is set when a stage with a clamp is written
to the banks, so the flush, which writes nothing, never sets it. A job start or
an abort clears it.

This is the grouped dump of "VLSI Architecture of a Multi-Constellation GNSS
Acquisition Engine", Section IV, with one change. The paper rotates each group
by i mod N inside the branches before shifting out. We keep the branches at one
mux and rotate once, in a shared 8-lane rotator between the stage register and
the banks. The reader undoes the rotation.

Banks, slots and reader
~~~~~~~~~~~~~~~~~~~~~~~

Each bank is a 1,024 x 32 bit-masked RAM with two 16-bit entries a word, and a
dump writes one half. With one slot (L above 32) entry (j, i) goes to address
8j + i div 8, and with two slots to 8j + 4s + i div 8 for slot s. Either way
one word read in all eight banks returns sixteen consecutive segments of one
branch. Slots are used strictly in order, so four 2-bit counters (claimed,
full, read, released) describe them.

``mrj_corr_reader`` serves one slot command at a time and reads each branch's
ceil(L/16) words twice. The first reads only OR together, over the used
entries, the bits below the sign that differ from it, which gives the frame's
exponent (see "FFT" in the interface specification). The second reads fill a
one-word stream buffer, from which the entries leave one a clock, shifted by
the exponent, followed by N - L zero points. The next branch's exponent reads
go out while the current frame streams. Reading twice costs a bank cycle per 16
entries and saves a frame buffer. A frame of N points needs at most N/8 reads,
so the reader holds the banks for at most one cycle in eight. The slot is
released when the FFT takes the last point of the pass.

FFT
---

``mrj_fft`` is a radix-2 single-path delay-feedback FFT of six stages, with
delay lines of 32 down to 1 points. A job of N points uses the last log2 N
stages, and the first stage in use takes the input register directly. Each
stage (``mrj_fft_stage``) picks its phase from the position tag of the incoming
point. In the first half of a block the point enters the delay line while the
line emits the stored difference of the previous block. In the second half the
line head and the point form the butterfly, the sum leaves and the difference
enters the line. Both outputs pass one twiddle multiplier, the sum with a
weight of 1,024, which gives the ``(u + 1) >>> 1`` rounding. The multiplier has
three registers (operands, partial products, rounded result) and saturates on
its way out. A stage flags a valid output that it saturated, and the FFT keeps
the OR of these flags in a sticky register (``sat_o``) from one job start or
abort to the next. The 12-bit weight is split into two 6-bit halves because a whole
17 x 12 product was too slow at the slow corner.

The twiddle ROM (``mrj_fft_twiddle``) holds the 32 entries of T64 and is
written by ``rtl/fft/gen_twiddle.py``. A stage with delay D uses entry
(p mod D) x 32/D for position p.

The pipeline moves one step (a tick) for each point taken from a two-entry
input buffer, so gaps in the input simply hold it. A four-entry FIFO carries
each frame's branch, exponent and ``pass_last`` from its first point to its
last output, and a two-entry output buffer absorbs back-pressure. When the
input stops at a frame boundary for four cycles with points still inside, the
FFT ticks empty points until the pipeline is empty, then restarts its frame
count. A frame that arrives during this drain joins at the next boundary.

Noncoherent stage
-----------------

Accumulation
~~~~~~~~~~~~

``mrj_noncoh`` takes FFT outputs in pairs, an even position and the odd one
after it, which share a word of the noncoherent RAM. The pair goes through
``mrj_noncoh_power`` (input register, squares, rounded sum, shift by 2e + z
with clamp). The old word is read while the pair is in the squares stage, added
with a clamp at 65,535 and written back five cycles after the odd cell arrived.
One word every two cycles lets reads and writes alternate at one cell a clock.
An odd cell three cycles after the previous one would read in the cycle of that
word's write, so it waits one cycle. The first pass of a block writes without
reading.

A word read before the previous word is written would miss that update, so when
the two have the same branch and word, the value is forwarded from the write
stage. Normal pass order does not repeat a word that closely, but the unit
testbench and the formal proof both drive it.

With tiled points, bin -N/2 sits at output position 1, half 1 of word 0. On the
last pass of a tiled block other than the lower guard point, that word also
reads the edge column (NB x 16) at its branch, and the kept value becomes the
minimum of its own sum and the previous point's sum. The block's own sum, not
the minimum, is then written to the column, the lower guard point's included,
so point 0 has a neighbour.

Peaks, noise and decision
~~~~~~~~~~~~~~~~~~~~~~~~~

On the last pass the two cells of each word are filtered (valid branch, kept
bin, see "Kept cells") and fed one a cycle to the total sum and count and to
``mrj_noncoh_peaks``. The list compares the cell with all four entries in one
stage and updates in the next. The comparison flags move with the entries, so a
cell compared against a list that changes under it still sees the right
entries. Each entry carries a fresh flag, cleared at the end of each block.

After a block's last pass the input stalls until the pipeline is empty. If
entry 1 is fresh, ``mrj_noncoh_window`` reads back the cells within W branches
(clipped to the valid ones) and F bins of it, one a clock, walking the bins in
index order and mapping each to its output position. The kept ones are summed
and replace the window sum and count. The read must end before the next block's
first pass overwrites the same words, hence the stall.

At job end ``mrj_noncoh_decide`` runs a serial restoring divider for the noise
mean (56 cycles, saturating), then forms both threshold products by
shift-and-add over the 16 threshold bits. The result waits in a register until
the sequencer takes it. Its saturated flag is the OR of the power and sum
clamps seen here and the sticky flags of the correlator and the FFT. Those are
set a cycle after their clamp, before the clamped point reaches noncoh, so
they are complete when the divider ends. An aborted job's result comes from
the sequencer with neither flag set.

Control
-------

``mrj_ctrl_regs`` decodes an APB transfer in its first cycle and answers from
registers in the next, so all APB outputs are flops and plain registers need no
wait state. The 26 staging registers are flops. ``MEMCODE`` and ``RESIDUE``
accesses go to the code generator over ``mem_req`` and wait for its response,
and a ``MEMCODE`` write with partial strobes is done as a read, a merge and a
write.

``mrj_ctrl_queue`` runs the push checks in five steps (queue full, fields, the
top point's code step and the window span, the extreme code words and the
window end, the limits) and then writes eight 64-bit words into the queue RAM:
the descriptor, L x M and the window end. The code source of each entry is also
kept in flops for the memory-code guard. Pushes and job loads share the RAM
port, and whichever begins first runs to completion, which is why a push waits
longer while a job is being loaded.

The field step also refuses tiled points (S = N) with fewer segments than N,
because the zero-padded frame would spread a signal at one point edge into the
bins next to the opposite edge. The formal build, with at most four segments,
therefore accepts no tiled job.

``mrj_ctrl_seq`` holds the loop counters and the running carrier and code
words, steps them at each issued pass and counts ``RES_CYCLES``. Results go
into a four-entry flop FIFO (``mrj_ctrl_fifo``) behind the ``RES_*`` registers.

Memories
--------

``mrj_ram_sp`` and ``mrj_ram_sp_mask`` map a RAM to an IHP macro when
``MRJ_IHP_MACROS`` is defined and the shape matches one. Any other shape
becomes a flop array of at most 4,096 bits, which happens only in the smaller
builds, and without the define all RAMs are behavioural models. In the product
build all of them are macros:

=============== ============== ================================ ====== =======
RAM             Logical size   Macro in the product build       Macros Bits
=============== ============== ================================ ====== =======
Capture buffer  65,536 x 4     RM_IHPSG13_1P_8192x32_c4         1      262,144
Coherent banks  8 x 2,048 x 16 RM_IHPSG13_1P_1024x32_c2_bm_bist 8      262,144
Noncoherent RAM 16,384 x 16    RM_IHPSG13_1P_8192x32_c4         1      262,144
Edge column     256 x 16       RM_IHPSG13_1P_256x16_c2_bm_bist  1      4,096
Residue table   16,384 x 1     RM_IHPSG13_1P_1024x16_c2_bm_bist 1      16,384
Memory code     4,096 x 1      RM_IHPSG13_1P_256x16_c2_bm_bist  1      4,096
Job queue       8 x 512        RM_IHPSG13_1P_64x64_c2_bm_bist   1      4,096
=============== ============== ================================ ====== =======

The total is 815,104 bits (796 Kbit), under the specification's limit of
800 Kbit by 4,096 bits. We computed it from the wrappers' mapping and the
product sizes. ``make synth`` counts the macro instances of its netlist and
checks the same limit. The edge column is declared without a mask, but no
unmasked 256 x 16 macro is mapped, so it uses the masked one with all mask bits
set.

The slow-corner clock-to-output of the larger macros uses most of the cycle, so
each macro output goes straight into a register before any logic.

Reset
-----

``rst_ni`` passes a two-stage synchronizer (``mrj_rst_sync``) in ``mrj_top``,
and the units see the synchronized reset, asserted asynchronously. The visible
effect of a reset is given in "Clock and reset".

==================================== ========================================
Reset                                Not reset
==================================== ========================================
State machines, counters, valid bits Branch accumulators (flushed at start)
APB, staging and interrupt registers NCO words and phases
Queue, command and FIFO pointers     Capture gather and read data registers
Capture and table valid, table prime FFT delay lines and products
Descriptor register ``job_words_q``  Power stages and write-stage values
Saved generator state                Stream rings and FIFO storage
Shift line and its feed              RAM contents
==================================== ========================================

A register that is not reset is written before it is read in a job, and the
branches are cleared by the flush at the job start. The descriptor register is
reset because all units see ``job_o`` before the first job.

The shift line is datapath but is reset all the same. Between the job start and
the first prefill the branches keep adding a zero sample times the tap. In
silicon that adds nothing whatever the tap holds, but in simulation an unknown
tap makes the sum unknown and spoils the accumulators for the rest of the job.

Abort
-----

``CTRL.ABORT`` reaches the sequencer in the cycle the access completes. Unless
the job's result is being written in that cycle, the sequencer stops issuing,
flushes both back-end command FIFOs and one cycle later pulses ``abort_i`` to
all units, which it also does when only a capture runs. The units then drop
their commands and clear their pipelines:

* Capture returns replay to idle and stops a capture in progress, which leaves
  the buffer invalid.
* Wipe-off clears its output register.
* The code generator returns to idle and stops the remainder units and any
  table build, which leaves the table invalid.
* The correlator clears its slot counters and the reader, and flushes the chain
  with the same shifts as at a job start.
* The FFT and the noncoherent stage clear their buffers, pipelines and commands
  at once.

The sequencer ignores the idle flags for three cycles, because they can still
show the state before the abort. It then waits for ``units_idle`` and for any
queue load to finish, and writes the ``ABORTED`` result. The correlator takes
longest, with one flush shift per row. The specification's bounds are 64 cycles
from ``abort_i`` to each unit's ``idle_o`` and 256 cycles from the access to
the result. ``make formal`` proves the first for all six datapath units, and
proves that the sequencer writes the result within 66 cycles of accepting the
abort. Its assumptions, a queue load of at most 16 cycles and that no capture
or full result FIFO meets a running job, are proved on the whole control unit
by ``ctrl_bound``.