Marjoram-ACQ interface specification
====================================

Marjoram-ACQ stores one capture of 2-bit I/Q samples and searches it for one
satellite per job. A job correlates the capture against 256 half-chip code
phases at a time (a branch group), integrates each branch coherently over L
segments of M samples, transforms the L segment sums with an N-point FFT and
accumulates the power over repeats and SCPC halves. The engine then keeps the
four strongest cells, estimates the noise floor and compares both against the
job's thresholds. Firmware stages a job in registers, pushes it into an
eight-entry queue and reads one result per accepted job.

This document is what a verifier needs. Every number below is normative.
Arithmetic is exact integer arithmetic unless a width is stated. ``>>>`` is an
arithmetic shift right, ``mod`` always returns a non-negative value, and
``NB`` is the build's branch count (256 in the product, 32 in the layout
build, 8 in the formal build).

Ports
-----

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
     - Sample, see `Sample format`_
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 13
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

There is one clock. ``rst_ni`` is synchronized inside the block (two stages):
it asserts the internal reset at once and releases it on the second rising
edge after ``rst_ni`` rises. While the internal reset is asserted:

* ``pready_o`` is low, so an APB transfer started during reset or in the first
  cycle after ``rst_ni`` rises, or still in progress when the internal reset
  asserts (a ``CTRL.PUSH`` in its wait states, for example), is completed with
  wait states once the internal reset has released, and behaves exactly as it
  would in an idle engine;
* ``sample_valid_i`` is ignored and the sample counter does not count;
* ``irq_o`` is low.

Reset returns every register to its reset value, empties the job queue and the
result FIFO, marks the capture buffer and the residue table invalid and ends
any job or capture without a result. RAM contents are not cleared. Datapath
registers are not reset; the next job start flushes them.

Sample format
-------------

``sample_i[1:0]`` is I and ``sample_i[3:2]`` is Q. In each pair the upper bit
is the sign (1 is negative) and the lower bit the magnitude (1 is 3, 0 is 1),
so each component is one of -3, -1, +1, +3.

The front end strobes ``sample_valid_i`` for one cycle every 4, 20 or 40
cycles. The engine accepts any spacing of at least one cycle. The sample
counter (``SAMPLE_COUNT``) counts every strobe outside reset, starting at 0
and wrapping at 2^32.

Capture
-------

Writing ``CTRL.CAPTURE`` starts a capture of ``CAP_LEN`` samples (1 to 65,536
in the product build). ``CAP_LEN`` is read when the command is accepted. The
first strobe after the access completes is sample 0 of the buffer, and
``CAP_TAG`` takes the value that ``SAMPLE_COUNT`` had before that strobe
counted it. A strobe in the cycle the access completes is not stored. Samples
fill the buffer in order. The capture is done when ``CAP_LEN`` samples are
stored: the buffer becomes valid, ``CAP_COUNT`` equals ``CAP_LEN`` and
``IRQ_STATUS.CAPTURE_DONE`` is set.

While a capture is in progress the buffer is invalid and ``CAP_COUNT`` shows
the samples stored so far. A capture command is refused with PSLVERR
(``ERR_BUSY``) while a job runs or a capture is in progress, and with
``ERR_FIELD`` when ``CAP_LEN`` is 0 or above the buffer size. A capture
refused for both reasons reports ``ERR_BUSY``. A capture started over a valid
buffer invalidates it at once. Queued jobs do not start while a capture is in
progress.

Register map
------------

All registers are 32 bits. Reserved bits read as 0 and ignore writes. Writes
to read-write registers honor ``pstrb_i``. Command bits in ``CTRL`` act only
when ``pstrb_i[0]`` is set. An access to an address not listed is refused with
PSLVERR (``ERR_UNMAPPED``) and reads 0. A write to a read-only register is
refused with ``ERR_READ_ONLY`` and changes nothing. Every refused access sets
``ERR_CODE`` and ``IRQ_STATUS.ERROR``. Register accesses complete without wait
states except where stated.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D524A31
   * - 0x004
     - ``BUILD``
     - RO
     - [15:0] NB, [23:16] maximum L, [31:24] log2 of the buffer size
   * - 0x008
     - ``CTRL``
     - WO, reads 0
     - [0] PUSH, [1] ABORT, [2] FLUSH, [3] CAPTURE, [4] POP
   * - 0x00C
     - ``STATUS``
     - RO
     - [3:0] queued jobs, [6:4] results held, [8] job running,
       [9] capture busy, [10] capture valid, [11] table building,
       [12] queue full, [13] result available
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - [0] RESULT, [1] CAPTURE_DONE, [2] ERROR
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - [2:0] enables of the ``IRQ_STATUS`` bits
   * - 0x018
     - ``ERR_CODE``
     - RO
     - [3:0] reason of the last refused access
   * - 0x01C
     - ``FLUSH_COUNT``
     - RO
     - [3:0] jobs dropped by the last flush
   * - 0x020
     - ``CAP_LEN``
     - RW
     - [16:0] samples to capture
   * - 0x024
     - ``CAP_TAG``
     - RO
     - Sample count of buffer sample 0
   * - 0x028
     - ``CAP_COUNT``
     - RO
     - [16:0] samples stored
   * - 0x02C
     - ``SAMPLE_COUNT``
     - RO
     - Free-running sample counter
   * - 0x030
     - ``TABLE_PRIME``
     - RO
     - [13:0] prime of the residue table, [31] table valid
   * - 0x040
     - ``JOB_TAG``
     - RW
     - [15:0] tag returned with the result
   * - 0x044
     - ``JOB_MODE``
     - RW
     - [1:0] code source, [3:2] sub-carrier, [4] SCPC, [5] Weil mode
   * - 0x048
     - ``CODE_LEN``
     - RW
     - [13:0] code length in chips
   * - 0x04C to 0x058
     - ``LFSR_A_TAPS``, ``LFSR_A_INIT``, ``LFSR_A_OUT``, ``LFSR_A_SHORT``
     - RW
     - [13:0] each, see `LFSR codes`_
   * - 0x05C to 0x068
     - ``LFSR_B_TAPS``, ``LFSR_B_INIT``, ``LFSR_B_OUT``, ``LFSR_B_SHORT``
     - RW
     - [13:0] each
   * - 0x06C
     - ``WEIL_PRIME``
     - RW
     - [13:0] Legendre prime
   * - 0x070
     - ``WEIL_INDEX``
     - RW
     - [13:0] Weil index w
   * - 0x074
     - ``WEIL_POS``
     - RW
     - [13:0] insertion index or truncation start p
   * - 0x078
     - ``SEGMENTS``
     - RW
     - [12:0] M, [22:16] L, [25:24] FFT size (0: 16, 1: 32, 2: 64)
   * - 0x07C
     - ``REPEATS``
     - RW
     - [7:0] R
   * - 0x080
     - ``WINDOW_OFFSET``
     - RW
     - [15:0] first buffer sample of the job
   * - 0x084
     - ``CARR_START``
     - RW
     - Carrier word of point 0
   * - 0x088
     - ``CARR_STEP``
     - RW
     - Carrier word step between points
   * - 0x08C
     - ``CODE_START``
     - RW
     - Code word of point 0
   * - 0x090
     - ``CODE_STEP``
     - RW
     - Code word step between points (two's complement)
   * - 0x094
     - ``FREQ``
     - RW
     - [6:0] point count P, [14:8] step S in bins
   * - 0x098
     - ``PHASE``
     - RW
     - [14:0] first half-chip phase, [30:16] phase count
   * - 0x09C
     - ``SHIFTS``
     - RW
     - [3:0] coherent shift, [12:8] noncoherent shift
   * - 0x0A0
     - ``EXCLUSION``
     - RW
     - [7:0] W in half-chips, [13:8] F in bins
   * - 0x0A4
     - ``THRESH``
     - RW
     - [15:0] Tpn, [31:16] T12, both unsigned with 8 fraction bits
   * - 0x100
     - ``RES_INFO``
     - RO
     - [15:0] tag, [18:16] status, [20] detected, [21] saturated,
       [31] result present
   * - 0x104
     - ``RES_NOISE``
     - RO
     - Noise mean with 8 fraction bits
   * - 0x108
     - ``RES_CYCLES``
     - RO
     - Cycles from job start to result
   * - 0x10C + 8n
     - ``RES_PEAKn_VALUE``
     - RO
     - [15:0] value, [31] peak present (n = 0 to 3)
   * - 0x110 + 8n
     - ``RES_PEAKn_POS``
     - RO
     - [14:0] phase, [22:16] bin (two's complement), [30:24] point; 0 for an
       absent peak
   * - 0x800 to 0x9FC
     - ``MEMCODE[i]``
     - RW
     - Memory-code chips 32i to 32i+31, chip 32i+j in bit j
   * - 0x1000 to 0x17FC
     - ``RESIDUE[i]``
     - RO
     - Residue-table entries 32i to 32i+31, entry 32i+j in bit j

``CTRL`` takes exactly one command bit per write. A write with no bit or more
than one bit set is refused with ``ERR_FIELD``. A ``CTRL`` write with
``pstrb_i[0]`` clear is accepted and does nothing. Registers other than
``ID``, ``BUILD``, ``MEMCODE`` and ``RESIDUE`` reset to 0. The job staging
registers (0x040 to 0x0A4) read back as written and are not changed by a
push. The ``RES_*`` registers show the oldest unread result and read 0 when
the FIFO is empty. Accesses to ``MEMCODE`` and ``RESIDUE`` take wait states,
and so does a ``CTRL.PUSH`` write (about 13 cycles, up to about 22 while a job
is being loaded), because the descriptor is written into the queue RAM before
the access completes.

``ERR_CODE`` values: 0 none, 1 queue full, 2 invalid field, 3 code step limit,
4 busy, 5 memory code in use, 6 unmapped, 7 read-only, 8 residue table busy,
9 result FIFO empty.

Jobs
----

Job fields
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Symbol
     - Valid range at push
   * - code source
     - 
     - 0 LFSR, 1 Weil, 2 memory
   * - sub-carrier
     - 
     - 0 none, 1 BOC(1,1) sine, 2 BOC(1,1) cosine
   * - SCPC
     - H
     - SCPC needs a BOC sub-carrier; H is 2 with SCPC and 1 without
   * - code length
     - C
     - 1 to 16,383; at most 4,096 for the memory code and at least 4 for
       Weil codes
   * - Weil prime
     - Np
     - 3 to 16,383, odd (Weil jobs only)
   * - segment length
     - M
     - 32 to 4,096
   * - segment count
     - L
     - 1 to the build maximum (64), and L at most N
   * - FFT size
     - N
     - 16, 32 or 64
   * - repeats
     - R
     - 1 to 255
   * - point count
     - P
     - 1 to 127
   * - step in bins
     - S
     - even, 2 to N, and N only when L is N
   * - first phase
     - h0
     - below 2C
   * - phase count
     - Nh
     - 1 to 2C
   * - code words
     - 
     - ``CODE_START + f x CODE_STEP`` computed without wrap-around
       (``CODE_STEP`` signed) lies in 0 to 0xC0000000 for every point run,
       guard points included, and in 0 to 0x60000000 with SCPC

A push is refused with PSLVERR, and the queue is left unchanged, when the
queue holds eight jobs (``ERR_QUEUE_FULL``), when a field is out of range
(``ERR_FIELD``) or when a code word is above its limit (``ERR_CODE_STEP``),
checked in that order. The code-word limit keeps the shift line within three
quarter-chips per sample. The SCPC limit keeps at least about 2.7 samples a
chip, because at two samples a chip every branch sees only two of the four
quarters and the sine and cosine replicas become equal up to sign.

Job order and start
~~~~~~~~~~~~~~~~~~~

Jobs run one at a time in push order. The head of the queue starts when no
job runs, no capture and no ``MEMCODE`` or ``RESIDUE`` access is in progress,
and the result FIFO (four entries) has a free entry. A job therefore always
has room for its single result. The head starts within 8 cycles once these
conditions hold. The job start is the cycle the job leaves the queue. A job
that finds no valid capture ends at once with status ``NO_CAPTURE``. A job
whose last window would run past the buffer, that is
``WINDOW_OFFSET + R x L x M`` above ``CAP_COUNT``, ends at once with status
``BAD_WINDOW``. ``ABORTED``, ``BAD_WINDOW`` and ``NO_CAPTURE`` results carry
the tag, zero peaks and zero noise, and are neither detected nor saturated.

Loops
~~~~~

A job searches the half-chip phases ``h0`` to ``h0 + Nh - 1`` (modulo 2C)
in G = ceil(Nh / NB) branch groups. Branch k of group g has phase
``(h0 + NB x g + k) mod 2C`` and is valid when ``NB x g + k < Nh``. Only valid
branches enter the peak list and the noise floor.

The loops, outermost first, are: group g; frequency point f; SCPC half h;
repeat r. One (g, f) pair is a block. One (g, f, h, r) is a pass. A pass
replays window r, the L x M buffer samples from ``WINDOW_OFFSET + r x L x M``.

With tiled points (S = N) each group also runs a lower guard point f = -1
before point 0 and an upper guard point f = P after point P-1. Guard points
run exactly like other points, including their passes, and only differ in
the cells they keep. Tiled points need L = N, because with a zero-padded frame
a signal near one edge of a point also lights the bins at the other edge,
which the kept-cell rule does not resolve. Without tiling (S < N) the points
are 0 to P-1.

The carrier word of point f is ``CARR_START + f x CARR_STEP`` and its code
word is ``CODE_START + f x CODE_STEP``, both modulo 2^32.

Job duration
~~~~~~~~~~~~

The passes of a job are of three kinds. The first pass of each group (a seek
pass) moves the code generator to the group's first phase. The other passes
that replay window 0 (first passes) restore the code generator and refill the
shift line, and the passes of later windows (next passes) carry on where the
window before them stopped. With P' points per group (P + 2 with tiled points, P
otherwise), a job runs G seek passes, G x (P' x H - 1) first passes and
G x P' x H x (R - 1) next passes.

A job that is not aborted writes its result at most T_job cycles after its
start, so its ``RES_CYCLES`` is at most

``T_job = 18 + T_init + G x T_seek + G x (P' x H - 1) x T_first + G x P' x H x (R - 1) x T_next + T_end``

with the terms below. W and F are the exclusion fields and Np the Weil prime.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - What it covers
   * - B
     - ``2 x NB x N + 2 x N + min(2W + 1, NB) x min(2F + 1, N) + 64``
     - One pass through the reader, the FFT and the noncoherent stage,
       including the window read at the end of a block
   * - T_next
     - ``L x (M + NB/4 + 7) + B + N + 32``
     - A next pass: at most B waiting for a free slot, then L segments and
       their dumps
   * - T_first
     - ``T_next + NB + 16``
     - A first pass, which adds the restore and the prefill of the shift line
   * - T_seek
     - ``T_first + C``
     - A seek pass, which adds the seek at one chip a clock
   * - T_init
     - 18, or ``1044 + (Np - 1) / 2`` for a Weil job that builds the residue
       table
     - The code generator's setup after the job start
   * - T_end
     - ``T_seek + 4 x B + 200``
     - The passes still in the back end when the last pass is issued, the
       noise floor and the decision

The constant 18 covers the descriptor load (at most 16 cycles), the capture
and window checks and the job start. For example, the GPS L1 C/A search of the
product build (NB = 256, G = 8, 42 tiled points so P' = 44, L = 16,
M = 1,023, N = 16, H = 1, R = 1, C = 1,023, W = 3, F = 2) has B = 8,323 and
T_job = 9,272,626 cycles. The bound charges every pass with the longest wait
each unit may take, so it lies well above the running time (6,050,601 cycles
in ``make gps-cycles``).

A job aborted by an access that completes A cycles after its start writes its
result at most ``A + T_abort`` cycles after its start, with T_abort the abort
bound of `Abort, flush and conflicts`_. A job that fails the capture or window
check writes its result at most 17 cycles after its start.

Signal processing
-----------------

The definitions below fix every value the result depends on.

Carrier wipe-off
~~~~~~~~~~~~~~~~

Let s count the replayed samples of one half of a block, from 0 at the first
sample of window 0 through all R windows. The carrier phase is a 32-bit
value, 0 at s = 0, and grows by the point's carrier word after every sample.
Its top three bits select a sector q, and the tables give

.. list-table::
   :header-rows: 1

   * - q
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - sin
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

The mixed sample is ``Im = I cos + Q sin`` and ``Qm = Q cos - I sin``, so
``|Im|`` and ``|Qm|`` are at most 9.

Code NCO
~~~~~~~~

A 30-bit accumulator a is 0 at s = 0. For each sample,
``t = a + word`` (33 bits), the step is ``d(s) = t >> 30`` (0 to 3) and the
accumulator becomes ``t mod 2^30``. ``Q(s)``, the sum of d over all samples
before s, counts quarter-chips.

Code sequences
~~~~~~~~~~~~~~

The code is a sequence of C chips ``c(n)`` of value 0 or 1, repeated with
period C. A chip of value 0 is +1 and a chip of value 1 is -1.

LFSR codes
^^^^^^^^^^

Each register has 14 stages, s1 to s14, loaded from ``INIT`` (stage i from
bit i-1). A chip is output, then the register shifts: stage i takes stage
i-1 and s1 takes the XOR of the stages whose ``TAPS`` bit is set. The output
of a register is the XOR of the stages whose ``OUT`` bit is set, and
``c(n)`` is the XOR of both outputs. A register whose ``SHORT`` value is not 0
reloads ``INIT`` instead of shifting after every ``SHORT`` chips counted from
its last reload. Both registers reload ``INIT`` after chip C-1, so the code
repeats with period C. For example, the GPS C/A code of PRN 1 uses
``TAPS_A`` = 0x204 (stages 3 and 10), ``OUT_A`` = 0x200, ``TAPS_B`` = 0x3A6
(stages 2, 3, 6, 8, 9 and 10), ``OUT_B`` = 0x022 (stages 2 and 6), both
``INIT`` 0x3FF, C = 1,023.

Weil codes
^^^^^^^^^^

The residue table holds ``T(k)`` for k below Np: 1 when k equals
``x^2 mod Np`` for some x from 1 to (Np - 1)/2, otherwise 0. For a prime Np
these are the nonzero squares, so ``T(0)`` is 0. The Weil sequence is
``W(k) = T(k) xor T((k + w) mod Np)``. In insertion mode the code is
``W(n)`` for n below p-1, then the seven chips 0, 1, 1, 0, 1, 0, 0, then
``W(n - 7)``, indices taken modulo Np; C is normally Np + 7. In truncation mode
``c(n) = W((n + p - 1) mod Np)`` for n below C. The table is rebuilt at the
start of a Weil job whose prime differs from ``TABLE_PRIME`` or finds the
table invalid. The prime in ``TABLE_PRIME`` changes only when a build
completes. The valid bit is cleared when a build starts, because the old table
is cleared first, and set when the build completes, so an aborted build leaves
the table invalid and the next Weil job rebuilds it.

Memory code
^^^^^^^^^^^

``c(n)`` is ``MEMCODE`` chip n.

Replica
~~~~~~~

Quarter-chip m of the replica is the chip ``c((m div 4) mod C)`` as +1 or -1,
times the sub-carrier value for ``m mod 4``: always +1 without sub-carrier,
(+1, +1, -1, -1) for sine and (+1, -1, -1, +1) for cosine. With SCPC the
first half uses sine and the second cosine.

Branch k of a group whose branch 0 has phase hb multiplies sample s by
quarter ``2 hb + 2k + Q(s)`` (taken modulo 4C). A signal whose code phase is
x chips at s = 0 therefore peaks at the branch of phase 2x.

Coherent sums
~~~~~~~~~~~~~

For each valid or invalid branch k and segment i (0 to L-1) the sums of
``Im`` times the replica and of ``Qm`` times the replica over the M samples of
the segment are formed exactly. Each is requantized with the coherent shift
c: ``v = (x + 2^(c-1)) >>> c`` for c above 0, ``v = x`` for c = 0, then
clamped to -127 to 127. The entry is ``(vI, vQ)``.

FFT
~~~

The frame of a branch is its L entries followed by N - L zero entries. Its
exponent e is the smallest count, over all 2N components, of the bits below
the sign bit that equal the sign bit in an 8-bit two's complement value
(7 for 0 and -1, 1 for -64, and 0 for 64 to 127 and -65 to -127). The FFT input is
``a(i) = (x(i) << e) x 128`` in 16-bit components.

The FFT is a radix-2 decimation in frequency of log2 N stages. A stage
splits every block of n points (n = N, N/2, ..., 2) into its halves. For
i below n/2, with ``u = a(i) + a(i + n/2)`` and ``v = a(i) - a(i + n/2)``:

* ``a'(i) = (u + 1) >>> 1``, componentwise;
* ``t = v x w``, a complex product with ``w = T64((64/n) x i)``, and
  ``a'(i + n/2) = sat((t + 1024) >>> 11)``, componentwise.

``T64(j)`` is ``(round(1024 cos(2 pi j / 64)), -round(1024 sin(2 pi j / 64)))``
with rounding to nearest (no value falls on a half). ``sat`` clamps to
-32,768 to 32,767. Output position p of the last stage holds the bin whose
index is p bit-reversed in log2 N bits. Bin index β maps to the signed bin
``b = β`` for β below N/2 and ``b = β - N`` otherwise.

Power and accumulation
~~~~~~~~~~~~~~~~~~~~~~

With the noncoherent shift z and ``K = 2e + z``, the power of an output
``(X, Y)`` is ``X^2 + Y^2`` rounded as ``(power + 2^(K-1)) >> K`` for K above
0, and clamped to 65,535. The first pass of a block stores each cell. Later
passes add to it, clamping the sum to 65,535. Any clamp in the job sets the
result's saturated flag: the coherent requantizer, the FFT, the power or the
accumulation, in any branch and any pass, guard points included. The peaks
of a saturated result can lie off the signal, because clamped cells tie.

Kept cells
~~~~~~~~~~

After the last pass of a block, the cells of valid branches that the block
keeps enter the peak list and the noise floor, with these values:

* S below N: bins -S/2 to S/2-1, each with its own value;
* S = N, points 0 to P-1: every bin. Bin -N/2 takes the minimum of its own
  accumulated value and the accumulated (not the resolved) value of bin -N/2
  of the previous point of the group (the lower guard point for point 0) at
  the same branch;
* S = N, lower guard point: no cell;
* S = N, upper guard point: bin -N/2 only, resolved the same way.

A kept cell's absolute bin is ``u = f x S + b`` and its phase is the branch's
phase. The cell stream order is group, point, branch k, then output position p.

Peak list
~~~~~~~~~

The list holds up to four entries, ordered by value, largest first, with
equal values in arrival order. A cell and an entry match when their phase
distance ``min(|dh|, 2C - |dh|)`` is at most W and their bin distance
``min(|du| mod N, N - (|du| mod N))`` is at most F. For each kept cell in
stream order:

#. if any matching entry has a value at least the cell's, the cell is
   dropped;
#. otherwise every matching entry is removed, and the cell is inserted after
   all entries of equal or larger value; a fifth entry is dropped.

Noise floor
~~~~~~~~~~~

The job keeps the sum and count of all kept cells. After each block, if
entry 1 of the list is a cell of that block, the window sum and count are
replaced by the sum and count of that block's kept cells whose branch index
differs from the peak's by at most W and whose bin distance (as above, modulo
N) is at most F. Otherwise they stay. At job end, with n the total count
minus the window count, the noise mean is 0 when n is 0 and otherwise
``floor(256 x (total sum - window sum) / n)``, clamped to 2^32 - 1.

Decision
~~~~~~~~

The job detects when peak 1 is present,
``peak1 x 65536 >= Tpn x noise`` and ``peak1 x 256 >= T12 x peak2``, with
peak2 taken as 0 when absent.

Results and interrupt
---------------------

Every accepted job writes exactly one result into the four-entry FIFO, with
the status 0 (done), 1 (aborted), 2 (bad window) or 3 (no capture). A peak
reports its value, its point f (0 to P, the upper guard point being P), its
signed bin b and its phase. ``RES_CYCLES`` counts the cycles from the job
start to the cycle the result is written. ``CTRL.POP`` removes the oldest
result and is refused with ``ERR_RESULT_EMPTY`` when there is none. A
result write sets ``IRQ_STATUS.RESULT``. A write of 1 to an ``IRQ_STATUS``
bit in the cycle its condition sets it leaves the bit set. ``irq_o`` is the
OR of the ``IRQ_STATUS`` bits whose enable is set, one cycle after they
change.

Abort, flush and conflicts
--------------------------

``CTRL.ABORT`` ends the running job with status ``ABORTED``. The result is
written at most 256 cycles after the access completes, and the next queued
job then starts normally. Abort also stops a capture in progress and leaves
the buffer invalid. With neither a job nor a capture running, abort has no
effect. Queued jobs are not touched by abort.

``CTRL.FLUSH`` empties the queue and writes the number of dropped jobs to
``FLUSH_COUNT``. It does not touch the running job.

Where two requests meet, the outcome is:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Push while the queue holds eight jobs
     - Refused, ``ERR_QUEUE_FULL``, queue unchanged
   * - Push in the same cycle a job starts
     - Both happen; the start takes the old head
   * - Capture while a job runs or a capture runs
     - Refused, ``ERR_BUSY``
   * - Capture in the transfer right after an abort that stopped a capture
       (completing two cycles after it)
     - Refused, ``ERR_BUSY``; from three cycles after the abort it is
       accepted
   * - ``MEMCODE`` access while a queued or running job uses the memory code
     - Refused, ``ERR_MEMCODE_USED``, memory unchanged
   * - ``RESIDUE`` read while the table is being built or a Weil job runs
     - Refused, ``ERR_TABLE_BUSY``
   * - Abort while the job's result is being written
     - The job ends with its own status; abort has no further effect
   * - Result FIFO full
     - Queued jobs wait; nothing is lost
   * - Sample strobe while no capture runs
     - Counted, not stored

Internal interfaces
-------------------

This part is for the designers. Every transfer between units is a valid and
ready handshake carrying a packed struct from ``mrj_pkg``, except the replay
stream, which has a valid bit and cannot stall.

Every unit has ``clk_i``, ``rst_ni`` (the synchronized reset), ``job_i`` (the
running job's descriptor, stable from ``job_start_i`` to the result),
``job_start_i`` (one-cycle pulse), ``abort_i`` (one-cycle pulse) and
``idle_o``. After ``abort_i`` a unit drops its commands, clears its
pipelines and raises ``idle_o`` within 64 cycles. ``idle_o`` is high whenever
the unit holds no command and no data of a pass.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Meaning
   * - ctrl
     - capture
     - ``cap_start``, ``cap_len``
     - Start a capture
   * - capture
     - ctrl
     - ``cap_status`` (``cap_status_t``)
     - Busy, valid, length, time tag, sample count
   * - ctrl
     - capture, wipeoff, codegen, corr
     - ``pass_valid``, ``pass_ready``, ``pass`` (``pass_cmd_t``)
     - One command a pass; ``pass_valid`` to the units is already the fire
       (ctrl valid and every unit's ready), and each unit takes the command in
       that cycle
   * - codegen
     - capture
     - ``line_ready``
     - Seek and prefill of the current pass are done
   * - corr
     - capture
     - ``acc_ready``
     - Slot claimed and accumulators clear for the current pass
   * - capture
     - wipeoff
     - ``rep`` (``rep_t``)
     - Replayed sample, at most one a cycle
   * - wipeoff
     - corr
     - ``mix`` (``mix_t``)
     - Mixed sample, one cycle after ``rep``
   * - wipeoff
     - codegen
     - ``step``
     - Code NCO step of the sample in ``mix``, 0 when ``mix.valid`` is low
   * - codegen
     - corr
     - ``replica`` (NB bits)
     - Bit k set means branch k negates the sample this cycle
   * - corr
     - capture
     - ``dump_done``
     - Pulse: the dump of the segment just replayed is written
   * - ctrl
     - corr
     - ``rd_cmd_valid``, ``rd_cmd_ready``, ``rd_cmd`` (``slot_cmd_t``)
     - Read the next filled slot; corr holds two commands
   * - corr
     - fft
     - ``valid``, ``ready``, ``fft_in_t``
     - N points per branch, branches in order
   * - fft
     - noncoh
     - ``valid``, ``ready``, ``fft_out_t``
     - N outputs per frame in bit-reversed order
   * - ctrl
     - noncoh
     - ``blk_valid``, ``blk_ready``, ``blk`` (``blk_cmd_t``)
     - One a pass, in pass order; noncoh holds two commands; the lower guard
       point is sent as point 0x7F with ``guard_low`` set
   * - noncoh
     - ctrl
     - ``res_valid``, ``res_ready``, ``res`` (``nc_result_t``)
     - After the last pass of the job
   * - ctrl
     - codegen
     - ``mem_req_valid``, ``mem_req_ready``, ``mem_req`` (``mem_req_t``),
       ``mem_rsp_valid``, ``mem_rsp_rdata``
     - APB windows on the memory code and the residue table
   * - codegen
     - ctrl
     - ``table_prime``, ``table_valid``, ``table_building``
     - Residue table state

Replay timing. A sample replayed in cycle t reaches ``mix`` and ``step`` in
cycle t+1. In that cycle corr adds ``mix`` times the replica and codegen
shifts the line by ``step`` at the clock edge, so the replica seen by sample
s is the line after the steps of samples 0 to s-1. After a sample with
``seg_last`` capture stops until ``dump_done``; after ``pass_last`` it is
ready for the next pass command once the last dump is done.

Shift line. The line has 2 NB stages. Stage j holds quarter
``2 hb + j + Q(s)`` and branch k taps stage 2k. A shift by d moves stage
j + d into stage j and appends the next d quarters. At the first window of a
half (``pass.first_window``) codegen restores the state saved after the
group's seek and prefills all stages; ``pass.seek`` asks for the seek to chip
``hb div 2`` first.

Coherent banks. Branch j sits in lane j mod 8 and row j div 8. Entry
(j, i) goes to bank (j + i) mod 8 at address 8j + i div 8 with one slot
(L above 32) and 8j + 4s + i div 8 for slot s with two slots.

Frames. ``first`` and ``last`` mark the first and last point of a frame.
``pass_last`` is set on every point of the last frame of a pass, so the pass
ends with the point that has both ``last`` and ``pass_last``.

Noncoherent RAM. Cell (k, p) is in word 32k + p div 2, half p mod 2.
