Known issues
============

Each entry names a missed target, an open weakness or a part not built yet,
with its reason. No test of the suite is known to fail at the time of writing.
A failing test that is added later stays in the suite, is marked with
``known_issue`` in its ``tests.yaml`` and is listed here. A proof that does
not pass yet runs in ``make formal`` from the list ``FORMAL_KNOWN`` and is
listed here as well.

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
       checks the build with Verilator's lint of the 32-branch build only.
       The copies now include ``formal/``, whose checkers the testbenches
       bind.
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

Hold repair at the fast corner adds about 48,000 buffers (about 14% of the
cell area) in the 32-branch layout, because the repair aims at a 0.2 ns hold
margin. A smaller margin would trade that area for risk, so it was left.

Tracking engine
---------------

The tracking engine is under construction. Its specification
(``doc/trk_interface.rst``), package, register header, bit-true model and
five units with their own testbenches exist. It has no top yet, so none of
the plan's figures is measured.

Not built yet
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``mrj_trk_top``, ``mrj_trk_sync``, ``mrj_trk_ctrl``, the rest of
       ``mrj_trk_corr`` (NCO state and accumulator RAMs, pending entries,
       record write, measurements) and of ``mrj_trk_loops`` (loop-state RAM,
       interval intake, update write)
     - Not written yet. The top-level tests of ``doc/trk_design_review.rst``
       (T1 to T6) are planned and need the top.
   * - Weil and memory codes, secondary-code slots and the codegen top with
       its code state RAM
     - The code generator covers LFSR codes only.
   * - The tracking model's cycle-timed outputs
     - ``VISIT_MAX``, ``UPDATE_MAX``, wait states, ``irq_o``, event and status
       registers over time, the overruns, data FIFO overflow and reset in
       mid-run are not modelled yet.
   * - The tracking builds in synthesis and layout
     - The units were synthesized one by one with the synthesis script at
       the package's default sizes. No make target synthesizes the tracking
       product build yet.

Open weaknesses
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Phase lock within 300 ms at 38 dB-Hz is not shown
     - With the model's test profiles 4 of 20 runs locked in time. The loop
       profiles are a working choice for the tests, not a tuned design, and
       the 200-trial runs are not written.
   * - The C/N0 estimate reads low when the prompt amplitude varies
     - An E1C-like signal at 50 dB-Hz read 22 to 33 dB-Hz at 4.092 Msps in
       the model, because of the code loop's dead zone at whole samples a
       chip, so a loss-of-lock test on C/N0 can fire on strong signals.
   * - Little setup margin in the correlator lanes and the sequencer
     - Synthesized alone at the slow corner, the lanes meet 81.84 MHz by
       +0.03 ns and the sequencer by +0.02 ns (layout estimates). Their worst
       paths start at input ports under the constraints' 30% input delay, so
       the units that drive them must do so from registers.
   * - A loop update takes up to 154 cycles
     - The plan's figure is about 150. 64 channels take about 9,900 cycles,
       within the specification's 16,384-cycle bound.
   * - The sequencer keeps every channel's start sample in flip-flops
     - 2,048 of its 2,890 flip-flops. Reading them from the configuration RAM
       would save about 0.1 mm2.
   * - The sample input's 33-word flop array can be read past its end in
       the elaboration check's view
     - ``make elab`` warns on the read in ``mrj_ram_sp_mask``. The reads are
       asserted to stay in range in every test.
   * - Visits already commanded at a sample-buffer overrun run on samples
       that may be overwritten
     - At most two visits. Their channels are stopped, but a data word from
       such a visit can still be pushed.
   * - A 2-bit run tag can wrap
     - Four starts of one channel within about 20,000 cycles could let an old
       item through. The specification states this as a rule for firmware.
