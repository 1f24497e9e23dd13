Known issues
============

Each entry names a missed target, an open weakness or a part not built yet,
with its reason. The tests known to fail are the tracking engine's, listed
in its section below. A failing test stays in the suite, is marked with
``known_issue`` in its ``tests.yaml`` and is listed here. A proof that does
not pass yet runs in ``make formal`` from the list ``FORMAL_KNOWN`` and is
listed here as well. It is reported as known only while it ends undecided (a
time-out or an unknown result), and a counterexample fails the target.

Next to ``known_issue``, the field ``known_failure`` states how the test
fails. Its ``match`` list holds regular expressions that must each match a
line of the simulator's output, and its optional ``allow`` list holds those of
further failure lines that may appear, for example in one seed only. A
failure line is one that starts with ``ERROR`` or ``FATAL`` (the simulator's
``$error``, ``$fatal`` and assertion messages, and the testbenches' own error
lines), contains ``error:`` or ``fatal:`` (compile errors and Verilator's
``%Error``), contains ``TEST FAILED``, or contains ``mismatch`` other than a
count of zero. ``dv/run.py`` prints a failing run as ``KNOWN`` only when every
``match`` pattern is found and every failure line matches a pattern of either
list. Any other failure is printed as ``FAIL`` with the reason and fails the
run, and so is a time-out, a failed preparation, or an exit code with no
failure line. A listed test that passes is printed as ``PASS (listed as
known)`` and does not fail the run, but its entries should then be removed.
Verilator stops at the first failed assertion and words its messages
differently, so an entry may give a ``known_failure_verilator`` of the same
form for the coverage runs.

Acquisition engine
------------------

Missed targets
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Detection in the GPS timing setup (16 x 1,023 samples, N = 16, tiled
       2 kHz points): 64.5% detection (129 of 200) at 38 dB-Hz against at
       least 90%, at a peak-to-noise threshold set for 1% false alarms per
       search on 5,000 noise-only searches (1 false alarm in the 200
       reported noise-only trials) (``make trials``)
     - The 0.5 ms segments lose up to about 3.9 dB at 1 kHz from a point
       centre, and the half-chip straddle and scalloping add to that. At 1%
       false alarms the threshold is a peak-to-noise ratio of 19.37, and
       peak 1 lies at the truth in only 159 of the 200 trials even without a
       threshold, so no threshold reaches 90%. The trial setup (M = 512,
       L = 32, N = 64, S = 32) meets both targets.
   * - Detection accuracy in the GPS timing setup: 3 of the 129 detections
       lie more than one 125 Hz bin or one half-chip from the truth
       (``make trials``)
     - Two are the alias in the next point at the right phase, 2 kHz off.
       With tiled points the alias of a signal near a point edge is only
       about 2 dB weaker with independent noise and can win, and the
       modulo-N exclusion then removes the true cell. The third is a noise
       peak that beat a weak signal. The confirmation pass with shorter
       segments that would resolve the alias is not built.

Open weaknesses
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``.ci/run`` takes longer than the half hour it aims at
     - A clean run took 42 minutes on a 2-core machine: about 10 for the
       mutants (each tracking row runs a two-minute top-level test, and the
       proofs of M48 and M50 take about 4 and 3 minutes), 19 for coverage,
       which builds every case again in Verilator, and 8 for the tests.
   * - The job bound is proved unit by unit, but the shift-line prefill of
       Weil and memory codes is checked in simulation only
     - The front end proves the prefill for LFSR codes. For table codes an
       induction over the stream buffers did not close without invariants on
       their fill levels. The step from the unit bounds to the
       specification's terms is done by hand and checked against
       ``RES_CYCLES`` in every top-level test (``JobInSpecBound``). See
       ``formal/README.rst``, "Proof chain".
   * - The proofs hold in small ranges
     - Every proof runs on the 8-branch build, and the sequencer's proof
       covers up to two groups, points, halves and repeats with N = 16. The
       FFT's bound is proved for N = 16 only, by 2-induction with no cover
       task. The noncoherent bound fixes one branch group a trace and has no
       cover task, because a block end needs NB x N inputs.
   * - The cutpoints of the ``ctrl_bound`` tasks ``ctrl_load``,
       ``ctrl_start`` and ``ctrl_cover`` match no signal
     - Those proofs therefore run on the real staging registers, queue RAM
       and push checks rather than on free values. The proofs pass, but they
       cover only the descriptors that APB writes make. Correcting the names
       changes the tasks' run times and needs its own run.
   * - The specification's worst-case job bound for the GPS search is
       9,272,626 cycles, above the 7.2 million cycle target
     - The bound charges every pass with the longest wait each unit may
       take. The target is met by measurement (6,050,603 cycles,
       ``make gps-cycles``), not by the bound.
   * - Where an abort lands in the SCPC abort cases is estimated, not
       observed
     - The end of the sine half is placed from spans measured at the ports
       and swept at every cycle from 60 before to 79 after the estimate. The
       tests cannot see inside the engine.
   * - ``make gates`` simulates without delays and runs one top-level case
     - It shows function and the reset from unknown state, not timing, which
       the static timing of ``make synth`` and ``make pnr`` covers. The other
       cases run on the RTL only. Synthesis also turns 406 register bits with
       no reset into constants, so the netlist is more defined at power-up
       than the RTL for those bits.
   * - The mutant runner counts any failing simulator run as a kill
     - A mutant copy that does not compile in the simulator (for example a
       file list that names a missing file) would read as killed. The runner
       checks the build with Verilator's and slang's lint of the row's layout
       build only (32 branches, or 8 channels for the tracking engine). The
       copies include ``formal/``, whose checkers the testbenches bind.
   * - Tiled jobs cannot run on the 8-branch build
     - Tiled points need L = N, and that build holds at most 4 segments, so
       its push refuses every tiled job. The tiled edge cells and guard
       points are tested on the 32-branch and product builds, and proved on
       unit harnesses whose inputs are free.
   * - The FFT delay lines are flip-flops
     - About 3,400 flip-flops sit in the FFT, most of them in the 63-entry
       delay lines. Moving the two longest lines into SRAM would save area
       but the SRAM margin under the specification's 800 Kbit is only
       4,096 bits.

Not built yet
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Sign-off DRC and LVS of the layout
     - ``make pnr`` routes the 32-branch build, times it at both corners and
       proves the routed netlist equal to the RTL, but no KLayout DRC or LVS
       run was done.
   * - The confirmation pass for tiled detections (see the alias entry above)
     - Not designed yet.

Area notes
~~~~~~~~~~

Hold repair adds 48,767 buffers and delay cells (0.76 mm2, about 16% of the
standard-cell area) in the 32-branch layout (``make pnr``), because the repair aims at 0.45 ns of hold
slack. The clock uncertainty of the constraints (0.25 ns), which allows for
clock jitter and skew, is set for hold checks as well as setup. The repair adds
its own margin of 0.2 ns (``HOLD_SLACK_MARGIN``) on top, which leaves room for
the change from the wire estimates used during repair to the extracted wiring.
A smaller target would trade that area for risk, so it was left.

Tracking engine
---------------

The tracking engine is under construction and not part of release 1.0. All
eight units run together at the top level for GPS L1 C/A, and the top-level
tests compare every record, interval, update, data word, measurement and
register response with the model. What is missing or missed is listed here.

Failing tests
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``trk_top_update_offsets``
     - Updates land at 50 of the 52 offsets of their channel's
       fetch-to-write-back window, every one equal to the model, but never at
       offset 0, the cycle of the channel's own visit command, nor at
       offset 44, where the present loop and correlator timing places no
       update of the case. The correlator takes no loop write in a fetch
       cycle, and in this case no update was offered in one either, so the
       test cannot reach offset 0 as it stands. The log shows one update
       mismatch, "update offsets not reached: 0 44".
   * - ``trk_codegen_tiny``
     - A Weil table of prime 3 or 5 gives chip chunks too short for 2 chips a
       clock, so the code generator's ``WindowFilled`` and
       ``NextWindowFilled`` assertions fail and the testbench sees wrong
       windows. Seed 2 also fails ``ArrivalFits``. Primes from 7 up pass, and
       every listed signal uses a prime above 10,000.
   * - ``trk_top_overrun``
     - The sample-buffer overrun needs strobes closer than R cycles, which
       break the port's rule, so the input unit's ``StrobeSpacing`` and
       ``BufferOverrun`` checks fail, and so do the ``NoSampleOverrun``
       checks of seq and of the top. The same case built without the
       strobe-rule checks (``trk_top_overrun_fast_strobes``, define
       ``MRJ_TRK_FAST_STROBES``) passes: ``SAMPLE_OVERRUN`` is set, every
       channel stops and the restarts equal the model.

Missed targets
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 16,670 flip-flops in the product build against the plan's 12,000
       (``make synth``, after two attempts)
     - The first measurement gave 19,286. The first attempt moved ctrl's data
       FIFO words into a RAM with a registered head and packed its slot
       copies (ctrl alone 5,331 to 3,276), and moved seq's start samples into
       a RAM read one channel at a time (seq alone 2,890 to 1,199). The
       second kept corr's write-back state in its visit slot and narrowed its
       copies (corr 3,686 to 3,066) and let the loops' core update one copy
       of the loop state in place (loops 2,844 to 1,859). The Weil and
       memory-code streams (codegen 1,626 to 3,271) and the secondary
       matcher (sync 1,638 to 2,659) added about 2,700 in the same round.
       What is left in ctrl must answer without wait states or is smaller
       than a macro (616 in the profiles, 512 event bits, 576 in the slot
       copies), corr holds two visit slots (T7), and codegen's read-ahead
       streams hold up to 48 chips each.
   * - 348,160 bits of SRAM in 48 macros in the product build against the
       plan's 327,680 (``make synth``, measured once)
     - The residue tables (32,768 bits, in the plan's table) and the RAMs of
       this round (seq's start samples, ctrl's data FIFO and the matcher's
       searches, each a 64 x 64 macro of which the start samples and the
       FIFO use half) took the total past the budget. No reduction was tried
       yet. The lines above the plan's are listed under "Memories above the
       plan's lines".
   * - E1C phase lock within 300 ms in 70 of 200 trials (35.0%) and
       secondary sync within 400 ms in 80 of 200 (40.0%), one channel a
       satellite, against the plan's 95% and 99% (``make trk-trials``, second
       attempt)
     - Before secondary sync an E1C interval is one 4 ms epoch of unknown
       sign, so the frequency loop reads the frequency modulo 125 Hz, and a
       start more than 62.5 Hz off locks 125 Hz away (101 false locks). The
       first attempt gave 61 and 80. Firmware that starts four channels
       75 Hz apart and keeps the first to sync reaches secondary sync in 199
       of 200 trials and lock in 176, with one sync at a wrong phase. Half-
       epoch prompt sums that choose the alias gave 27 locks in 40 trials in
       a changed copy of the model and are not specified.

Not built yet
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The bound on a block's visits is not proved (``trk_visit:bound``)
     - Two attempts did not decide it. The property-directed engine ran up
       to 600 s, and then, with the assumption that starts come at least 26
       cycles apart (how fast ctrl's start path issues them, checked in
       simulation by ``StartAfterStart``), up to 420 s. K-induction fails on
       unreachable states even with two helper invariants. An induction
       still needs invariants on how long the start-sample reads hold back
       the first visit after a boundary and how long a pending decision
       lasts after a block that lists no channel. The task runs from
       ``FORMAL_KNOWN``, stopped after 120 s, and the bound is checked in
       every top-level test.
   * - The tracking proofs do not cover the e+2 timing of an update
     - ``trk_pending`` proves that every cut sees exactly the pending entry
       the loop writes left, once, but not that it is the cut of the
       update's target epoch. The top-level tests compare every update's
       cut with the model.
   * - Layout of the tracking builds
     - ``make pnr`` covers the acquisition engine only.
   * - The tracking model's cycle-timed outputs
     - ``VISIT_MAX``, ``UPDATE_MAX``, wait states, the timing of ``irq_o``,
       event and status registers over time and the overruns are not
       modelled. The data FIFO is replayed against each word's window of
       possible push times, and a reset is modelled as two runs with the RAM
       contents kept. Where a record overrun drops records, the tests check
       the records that arrive, not which ones were dropped.

Open weaknesses
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The C/N0 estimate reads low when the prompt amplitude varies
     - An E1C-like signal at 50 dB-Hz read 22 to 33 dB-Hz at 4.092 Msps in
       the model, because of the code loop's dead zone at whole samples a
       chip, so a loss-of-lock test on C/N0 can fire on strong signals. With
       the tuned profiles it read a median 26.8 dB-Hz for a true 30 dB-Hz at
       the end of the hold trials, which therefore leave ``CN0_THRESH`` off.
   * - Three mutant proofs run on the formal builds
     - The eqy jobs of M31 (8 branches), M47 (2 lanes) and M50 (4 channels)
       read the formal builds, to keep ``make mutants`` short. The logic they
       change does not depend on those sizes, but the proofs do not show it
       for the product builds. M47's job passed once on the 20-lane layout
       build as well. M48's job reads the layout build.
   * - Tracking cover points not reached
     - 33 of the 121 cover points are not reached in ``make coverage`` and
       are excluded with their reasons: the secondary-sync points, because
       the signal cases run in the simulator only, and windows no case aims
       at yet (a restart while a seek is queued, a loop write meeting the
       cut's clear, a write of 1 in the cycle a bit sets, a data word pushed
       in the cycle of a pop, 64 queued seeks, saturated counters).
   * - Little setup margin in the tracking engine
     - The whole product build meets 81.84 MHz by +0.29 ns (``make synth``,
       layout estimate of the flat run), with -2.59 ns before repair at ideal
       clocks. Synthesized alone in an earlier round, corr met it by
       +0.06 ns, loops by +0.08 ns, codegen by +0.16 ns, ctrl by +0.20 ns,
       seq by +0.20 ns and sync by +0.24 ns.
   * - A loop update takes up to 162 cycles with its RAM accesses
     - The plan's figure is about 150. The core takes up to 153 of them. 64
       queued intervals take about 10,400 cycles, within the specification's
       16,384-cycle bound.
   * - Memories above the plan's lines
     - The loop-state RAM holds 40,960 bits against the plan's 24 Kbit,
       because a channel's entry is 574 bits. Ctrl keeps the configuration as
       19 unpacked words a channel (40 Kbit), and sync uses thirteen 64 x 64
       macros (0.66 mm2).
   * - A restart of a channel whose seek is still queued keeps its place
     - The seek order holds each channel once, so the restarted channel is
       not moved to the back.
   * - Profile and lock writes while an old interval is in the loops
     - They are allowed once no channel is active, but an interval of a
       stopped channel can still be in the loops, whose core then sees its
       inputs change during an update (assertion ``CoreInputsHeld``).
   * - Sync positions after the epoch count wraps
     - Positions follow epoch differences, so after the 2^32 wrap (49.7 days
       at 1 ms) they can differ from the specified position when the bit or
       secondary length does not divide 2^32.
   * - Records that each follow an epoch gap
     - Sync takes 33 more cycles for each, so 64 of them take about 4,700
       cycles, more than a block but within the 20,000-cycle bound on an
       item's time in flight.
   * - The sample input's 33-word flop array can be read past its end in
       the elaboration check's view
     - ``make elab`` warns on the read in ``mrj_ram_sp_mask``. The reads are
       asserted to stay in range in every test.
   * - The loops' multiplier digit select can pass the end of its operand
       in the elaboration check's view
     - ``make elab`` warns on ``mul_digits`` in ``mrj_trk_loops_core``,
       because the digit counter is wider than the digit count needs. The
       step ends at the operand's last nonzero digit, so the select stays in
       range, but no assertion states this yet.
   * - Visits already commanded at a sample-buffer overrun run on samples
       that may be overwritten
     - At most two visits. Their channels are stopped, but a data word from
       such a visit can still be pushed.
   * - Half-cycle slips at 30 dB-Hz
     - In the hold trials 11 of 100 channels slipped 1 to 3 half cycles after
       the drop with no loss of lock, which flips data bits, and 52 lost and
       regained lock in the first 3 s, because the tracking profile taken at
       phase lock still runs on 1 ms intervals until bit sync (T10).
   * - A record waits at the head of the epoch queue while its channel's
       secondary search is open
     - It then holds up the records of every channel behind it. The bounds
       make this unreachable (a search ends within 17,408 cycles, the next
       record of a channel comes at least a code period later), and the
       assertion ``SearchInTime`` checks it in every test.
   * - The data FIFO relies on pushes at least two cycles apart
     - A push that meets a pop's RAM read waits one cycle in a staging
       register. Sync pushes at most every other cycle and APB pops are at
       least two cycles apart, both checked by assertions
       (``StageNeverOverrun``, ``SetupAfterDone``). No top-level case makes
       a push meet a pop's read, so the staging path is reached in no
       committed test.
   * - ``mrj_trk_seq.sv`` holds about 700 lines of logic, past the team's
       guide of about 600 for a split
     - The start-sample reads, probe, opening and places would make a
       submodule, but the proofs cut three of their signals by name, so the
       split waits for a change of the proof harness with it.
   * - The model does not time table builds
     - ``RESIDUE``, ``TABLE0`` and ``TABLE1`` reads during a build and the
       refusals of Weil starts during a build are filled in by the case
       generator (``gen_trk_table_cases.py``), which takes reads one or two
       samples after a build write to fall inside the build.
   * - A 2-bit run tag can wrap
     - Four starts of one channel within about 20,000 cycles could let an old
       item through. The specification states this as a rule for firmware.
