Tracking engine design review
=============================

The tracking engine's plan was reviewed before design work by a reviewer who
had not written it and was given only the requirements and the plan. The
reviewer worked concrete cases through it, recomputed its budgets and
reported the faults that could be shown. The plan's own figures held: 31
blocks of 2,640 cycles a millisecond, 33 cycles a visit at every rate, at
most 2,176 of the 2,640 cycles of a block in visits, 22-bit epoch sums and
about 255 Kbit of memories. Five faults were found between the units. T6
was found while the correlator lanes were built, T7 and T8 when the units
were first run together at the top level, T9 and T10 in the model's loop
trials, and T11 and T12 while state moved from flip-flops into RAMs.

Each row gives the failing case, its severity, the fix now in the plan and
in ``doc/trk_interface.rst``, and the test that covers it. Tests that are
not written yet are listed as planned, with the names they will have in the
test suite.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - 64 C/A channels: channel 10 is fetched during visit 9 and written back
       during visit 11. A loop write to its pending entry between the two is
       not seen by the visit, and the write-back then stores the fetched
       copy's empty pending field over it, so about 4% of the updates are
       lost. With one channel running, its next visit (itself, in the next
       block) is fetched before its own write-back and starts from stale
       state.
     - data corruption
     - Pending entries and their valid bits are kept apart from the fetched
       state and read at the cut, and a loop write beats the cut's clear in
       the same cycle. A channel's fetch never precedes its own write-back.
       The sequencer's fixed visit frames guarantee this, so no forwarding
       is needed.
     - Sequencer unit tests ``trk_seq_one``, ``trk_seq_two``,
       ``trk_seq_three``, ``trk_seq_full`` and ``trk_seq_tight*``, and the
       assertion ``FetchAfterWriteBack``. Top-level tests ``trk_top_few_1``,
       ``trk_top_few_2`` and ``trk_top_few_3`` (one, two and three channels,
       every update applied at its e+2 cut against the model) pass.
       ``trk_top_update_offsets`` reaches 50 of the 52 offsets of the
       fetch-to-write-back window with every update equal to the model, but
       not offsets 0 and 44, so it is a known issue. Proofs ``trk_visit:order``
       (fetch only after the channel's own write-back) and
       ``trk_pending:prove`` (every cut sees the pending entry, including
       writes between fetch and write-back, and a write beats the clear)
   * - T2
     - B1I at 20.46 Msps and +42 kHz has 55 Hz of code Doppler, so 20 lanes
       cover 2.00005 chips a clock and the chip window must step by 3 about
       every 18 ms. A generator built for 2 chips a clock falls a chip
       behind and the correlation collapses. Weil and memory codes exceed
       one chip a clock in the same way, and a half-chip step adds to it.
     - wrong result
     - The generator advances up to 3 chips a clock for LFSR codes and 2 for
       Weil and memory codes, with a 7-chip window that includes one chip of
       history. A start whose code word could exceed 2.5 or 1.5 chips a
       clock is refused.
     - Code generator unit tests ``trk_codegen_three`` (3 chips every clock
       across the period end) and ``trk_codegen_short``, and the lanes' test
       ``trk_corr_doppler`` at plus and minus 42 kHz. Top-level test
       ``trk_top_doppler`` (C/A at plus and minus 42 kHz with code Doppler,
       45 ms, against the model). Code generator unit tests
       ``trk_codegen_l1c``, ``_b1c``, ``_memory`` and ``_mixed`` (2 chips a
       clock in most clocks). Top-level tests ``trk_sig_doppler_b1i`` (B1I
       and C/A), ``trk_sig_doppler_e1c`` and ``trk_sig_doppler_b1c`` at plus
       and minus 42 kHz, each longer than the 18.2 ms (B1I) or 36.7 ms in
       which the code Doppler moves a clock's chip fraction through a whole
       chip, against the model
   * - T3
     - Searching the secondary code at one phase a clock on the record path
       costs 1,800 cycles a record for an L1C or B1C pilot. With 48 pilots
       searching and 16 C/A channels cutting in one block, the C/A records
       wait 86,400 cycles, past their next cut, so records are dropped and
       updates are late.
     - missed target
     - A background matcher compares 8 phases a clock on snapshots of the
       sign window, so 64 queued searches of 2,048 phases finish within
       17,408 cycles. Its result
       is applied when the channel's next record is taken, so the point of
       sync depends on the records only.
     - Top-level test ``trk_sig_secondary_load`` (48 pilots with 1,800-chip
       secondary codes searching and 16 C/A channels cutting in one block).
       Every record, interval and update equals the model, all 48 declare
       sync at epoch 33, no overrun is reported, and ``UPDATE_MAX`` was
       7,528 cycles against the specification's 16,384
   * - T4
     - E1C with a step of -1/2 chip at a cut: the prompt moves from 0 to
       4,091.5 chips and crosses the period end again ten samples later.
       This makes a second cut in the visit, a dropped 10-sample record, a
       double epoch count (a 4 ms jump of the reported code phase) and a
       slipped CS25 wipe-off.
     - wrong result
     - The step is a signed offset of the new epoch's start, so -1/2 makes
       the epoch C + 1/2 chips long and +1/2 makes it C - 1/2, with no
       second crossing. The window keeps chips of history (see T6).
     - Top-level tests ``trk_sig_bump_lfsr`` (eight BOC channels started on
       the side peak half a chip off, both step signs) and
       ``trk_sig_bump_e1c`` (E1C with CS25, steps before and after secondary
       sync). The stepped epoch starts at the first, second, third-to-last
       and last sample of a visit, and the epochs, measurements and wiped
       intervals equal the model
   * - T5
     - 64 channels cut in one block. Firmware stops channel 63 and restarts
       it on a new satellite two blocks later, before the loops reach the
       old run's interval at about 9,600 cycles. The old interval then
       overwrites the new run's loop state and pending words, so the new run
       starts at the old satellite's Doppler and never locks.
     - wrong result
     - A 2-bit run tag per channel increments at each start and travels with
       records, intervals, search results and updates. Sync, the loops and
       the correlator drop every item with a stale tag.
     - Top-level test ``trk_top_restart``: eleven channels stopped and
       restarted on other satellites right after a block in which all 64
       cut. A record still in sync's queue, old-run updates written after
       the restart and written but unapplied updates are all dropped by
       tag, and the new runs' records, intervals and updates equal the
       model. Proofs ``trk_record:stale``, ``trk_pending:prove`` and
       ``trk_interval:prove`` (a stale item changes no channel state)
   * - T6
     - Found while building the correlator lanes. E1C with d2 = 12/16 chip: a
       clock ends with the prompt 0.2 chip past the code period end and the
       pending update carries a step of -1/2, so the prompt restarts 0.3
       chip before the end and the very late tap of the next clock's first
       lane needs chip C - 2. A window with one chip of history would have
       to step back a chip, which an LFSR generator cannot do.
     - wrong result
     - The window keeps two chips of history wherever it can and never steps
       backward. After such a step it holds one chip of history until the
       next advance.
     - Unit tests ``trk_corr_cuts``, ``trk_corr_back_to_back`` and
       ``trk_corr_reset``, and the lanes' assertion ``HistoryKept``.
       Top-level test ``trk_sig_bump_far`` (d2 = 12/16, steps of -1/2 whose
       epochs need chip C - 2) against the model
   * - T7
     - Found at the top level. A start visit whose start sample lies in lane
       word 21 or later (at 20.46 Msps) gets its first word after the next
       visit's fetch. A correlator that holds one fetched visit, or a code
       generator primed at the fetch, gives the start visit the next
       channel's state (85 of 142 records wrong in ``trk_top_several``).
     - wrong result
     - The correlator keeps two visit slots, and the code generator holds a
       fetched entry until its window advance has handed the previous visit
       its primed state.
     - Top-level tests ``trk_top_several`` and ``trk_top_full``, and the
       code generator's assertions ``FetchedFree`` and ``StartPrimed``
   * - T8
     - Found while building the control unit. A start completes and an item
       of the old run (a status or event) reaches ctrl in the two cycles
       before the sequencer shows the new tag, so it passes the tag check
       and sets the new run's status.
     - wrong result
     - Ctrl treats a started channel as active with its new tag for four
       cycles from the status clear, until the sequencer's tag has caught
       up. Codegen, corr, sync and the loops also compare with the tag they
       took from the start.
     - ``trk_top_restart``, ``trk_top_control`` and ``trk_top_traffic_1``
       and ``_2`` restart channels at the top level and check each run's
       status and events against the model. The four-cycle window itself is
       not aimed at by any case
   * - T9
     - Found in the model's trials. E1C started 100 Hz off: before secondary
       sync every interval is one 4 ms epoch of unknown sign, so the
       two-quadrant frequency discriminator reads the frequency modulo
       125 Hz, and the loop pulls to 125 Hz off the signal, where the phase
       loop also locks and raises ``PHASE_LOCK``.
     - missed target
     - None in the specification. Firmware can start four channels 75 Hz
       apart and keep the first to sync (secondary sync in 199 of 200
       trials, lock in 176). Half-epoch prompt sums that choose the alias
       were tried in a changed copy of the model only (27 locks in 40
       trials).
     - ``make trk-trials`` (one channel: lock 70 and secondary sync 80 of
       200), a missed target in ``doc/known_issues.rst``
   * - T10
     - Found in the model's trials. A C/A channel switches to its tracking
       profile at phase lock, with 1 ms intervals, and its intervals grow to
       10 ms only at bit sync. No single phase-loop bandwidth keeps lock at
       30 dB-Hz and 100 Hz/s over both interval lengths.
     - missed target
     - With 5-epoch intervals after bit sync, a 17.5 Hz tracking PLL and a
       loss count of 40 the hold meets the plan. A third profile taken at
       bit sync held 8 of 8 trials with no slips in a changed copy of the
       model and is not specified.
     - ``make trk-trials`` (lock held in 99 of 100 trials)
   * - T11
     - Found while moving ctrl's data FIFO into a single-port RAM. Firmware
       pops with three words queued in the cycle that sync pushes a fourth.
       The pop must read the next word in that cycle so that ``DATA_INFO``
       answers without wait states at the next access, and the push has no
       ready, so one of the two would be lost.
     - data corruption
     - The pushed word waits one cycle in a staging register. This holds
       because APB pops are at least two cycles apart and sync pushes at
       most every other cycle, both checked by assertions
       (``SetupAfterDone``, ``StageNeverOverrun``).
     - The assertions above in every test. No top-level case makes a push
       meet a pop's read, which ``doc/known_issues.rst`` lists
   * - T12
     - Found while moving seq's start samples into a RAM read one channel at
       a time ahead of the boundary. After a ``RATE`` write the next block
       starts at the first strobe after the write, so seq cannot place the
       channels armed since against that block's first sample, decides them
       after the boundary and delays the first visit past the bound.
     - missed bound
     - The input unit reports the first sample of the block in progress
       once its first strobe has come (``trk_block_open_t``), and seq places
       the armed channels against it, so every boundary decides in its own
       cycle. The prefetch takes only channels whose seek is done.
     - Sequencer unit tests ``trk_seq_churn_rates`` and
       ``trk_seq_churn_rate_starts`` in the simulator and in Verilator
       builds, and the visit bound checked in every top-level test
