Design review
=============

The plan was reviewed before design work by reviewers who had not written it
and were given only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan added cases S1 to S5, and S6 was found later by searching tiled edge
cases against the design. Each row gives the failing case, its severity, the
fix now in the specification (or why there is none) and the test or run that
covers it. A row whose test does not exist yet or does not pass says so, and
the same item stands in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Tiled 2 kHz points with 0.5 ms segments: a signal at +900 Hz in point
       f also lights bin +7 of point f+1, only 1.7 dB down, which becomes
       peak 2 and fails the first-to-second test, or wins under noise.
     - wrong result
     - Bin distance in the peak list is taken modulo N, so alias copies fall
       in the first peak's exclusion window. Overlapped points keep only
       their central S bins.
     - ``top_doppler_tiled`` (+900 and +950 Hz), ``ctl_grid_tiled``, noncoh unit tests
   * - R2
     - Bin -N/2 of a tiled point aliases both of its edges, so a signal at
       +950 Hz was reported 2 kHz low.
     - wrong result
     - The cell at the boundary takes the minimum of bin -N/2 of both
       neighbouring points, kept in an edge-column buffer. The group is the
       outer loop so neighbours are consecutive.
     - ``top_doppler_tiled`` and ``ctl_grid_tiled`` (boundary, 50 Hz either side, negative bin)
   * - R3
     - The memory code is rewritten while an earlier memory-code job waits in
       the queue, so that job searches the wrong code.
     - wrong result
     - ``MEMCODE`` accesses are refused while a queued or running job uses
       the memory code.
     - ``codes_memcode_guard``, ``ctl_errors``, ``ctrl_unit``
   * - R4
     - With R = 2 the second window was prefilled again, moving every branch
       by 128 chips, so repeats added only noise.
     - missed target
     - Only the first window of each half prefills. Later windows continue
       the NCOs, the generator and the shift line.
     - ``top_repeats`` (R = 2 and R = 4 against the model)
   * - R5
     - An L = 40 job (one slot) followed by an L = 16 job (two slots): the
       second job's dumps overwrote the first job's last slot.
     - data corruption
     - Jobs never overlap. The next job starts after the previous result is
       written.
     - ``top_l40_then_l16``
   * - R6
     - The two-slot address 8j + i div 8 spans the whole bank, so slot 1
       overwrote branches 128 to 255 of slot 0.
     - data corruption
     - Two-slot address 8j + 4s + i div 8.
     - ``corr_l16_nb32_slots`` (both slots live) and every top-level case with L of 32 or less
   * - R7
     - Abort left the slot claim, the reader and issued commands alive, so
       the next job hung (L = 40) or its frames were shifted (L = 16).
     - hang, data corruption
     - Abort drops issued commands, frees slots and clears the reader, FFT,
       noncoherent stage and code generator. The job ends when every unit is
       idle.
     - ``ctl_abort_l16``, ``ctl_abort_l40``, ``ctl_abort_multi``,
       ``ctl_abort_scpc_sine``, ``ctl_abort_scpc_boundary``,
       ``ctl_abort_scpc_cosine``, ``corr_abort_*``; ``make formal`` proves
       each unit idle within 64 cycles of an abort, the sequencer's result
       within 66 cycles, and that proof's assumptions (``ctrl_bound``)
   * - R8
     - Abort during a residue-table build left a half-built table tagged
       with the job's prime.
     - wrong result
     - The prime is recorded only when a build completes.
     - ``ctl_abort_weil``, ``codegen_abort``
   * - R9
     - A capture could not be stopped, so with the strobe stopped the queue
       never moved.
     - hang
     - Abort also stops a capture and leaves the buffer invalid.
     - ``ctl_abort_capture``, ``top_queue_full``
   * - R10
     - A code step above 3 quarter-chips per sample was accepted and slipped
       the replica.
     - wrong result
     - Push refused when the code word of any point run exceeds 0xC0000000.
     - ``top_code_limit``, ``ctl_errors``, ``ctrl_unit``
   * - R11
     - 16 x 1,023, N = 16, tiled points cannot reach 90% detection at
       38 dB-Hz (loss about 4.3 dB against a 2.5 dB allowance).
     - missed target
     - The trials also run a setup that fits the requirement (M = 512,
       L = 32, N = 64, S = 32). The target is unchanged.
     - ``make trials``, results in the README; the GPS timing setup misses
       the detection target at a threshold set for 1% false alarms (see
       ``doc/known_issues.rst``)
   * - R12
     - 34 accumulator bits and 2 shift-line stages make exactly 36 flip-flops
       per branch, so any register inside the array breaks the limit.
     - missed target
     - No registers inside the array. The broadcast closes timing with buffer
       trees.
     - ``make synth``: 34 flip-flops in one branch and 36.00 per branch for the array with the shift line
   * - S1
     - Tiled GPS setup at 38 dB-Hz with the signal at bin +7: the alias in the
       next point is only 2.2 dB weaker with independent noise, wins in about
       15% of trials and is reported 16 bins from truth.
     - wrong result
     - None yet. A confirmation pass at the peak's point with shorter
       segments was proposed and is not built.
     - Not covered by a fix. ``make trials`` shows the effect in the GPS timing setup, listed in ``doc/known_issues.rst``
   * - S2
     - At two samples a chip the SCPC sine and cosine halves see the same
       replica up to sign, so SCPC does nothing.
     - wrong result
     - Push refused when SCPC is on and a code word exceeds 0x60000000
       (1.5 quarter-chips per sample).
     - ``ctl_errors``, ``top_code_limit``, ``ctrl_unit`` (0x60000000 and 0x60000001)
   * - S3
     - With 42 tiled points the outer edges (-42 and +42 kHz) are dropped or
       resolved against a far point, so signals there are missed or reported
       2 kHz inside.
     - missed target
     - Tiled jobs run a guard point below the first and above the last point.
       The lower one only loads the edge column, the upper one keeps only its
       edge bin.
     - ``ctl_grid_tiled`` (detections in the lowest and highest edge bins)
   * - S4
     - An aided search of 40 phases still correlates 256, and the extra
       phases enter the peak list and the noise floor.
     - wrong result
     - Only branches below the phase count of the job are valid, and only
       valid branches are kept.
     - ``ctl_grid_aided`` (strong signal on an invalid branch)
   * - S5
     - The noise window subtracted cells that were never added (bins outside
       the kept range, unresolved edge cells), so the noise sum went negative.
     - wrong result
     - The window sums exactly the kept cells of the peak's block with their
       kept values.
     - ``ctl_grid_aided`` (S = N/2 with a signal between kept bins, noise mean against the model), noncoh unit tests
   * - S6
     - Tiled points with fewer segments than FFT points (L < N): the
       zero-padded frame spreads a signal at one edge of a point into the
       bins next to the other edge, which hold frequencies beyond the point
       and are kept unresolved. Bin -N/2 then loses to its alias, so a signal
       at -1,276 Hz (M = 1,023, L = 16, N = 64) was reported at +693 Hz.
     - wrong result
     - A push with S = N and L < N is refused with ``ERR_FIELD``, so tiled
       points always have L = N. The GPS search tiles with L = N = 16.
     - ``top_tiled_segments`` (refused for N = 16, 32 and 64, accepted with L = N and with S = N/2), ``ctrl_unit``, model self-tests

The tracking engine's plan was reviewed the same way. Its table is in
``doc/trk_design_review.rst``.
