Known issues
============

Each entry names a missed target, an open weakness or a part not built yet,
with its reason. No test of the suite is known to fail at the time of writing.
A failing test that is added later stays in the suite, is marked with
``known_issue`` in its ``tests.yaml`` and is listed here.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Detection in the GPS timing setup (16 x 1,023 samples, N = 16, tiled
       2 kHz points): 73.5% detection (147 of 200) and 5% false alarms per
       search (10 of 200) at 38 dB-Hz, against at least 90% and at most 1%
       (``make trials``)
     - The 0.5 ms segments lose up to about 3.9 dB at 1 kHz from a point
       centre, and the half-chip straddle and scalloping add to that. The
       thresholds came from only 100 noise-only calibration searches, which
       set them too low for 1.4 million cells, so the false-alarm rate is
       also above target. The trial setup (M = 512, L = 32, N = 64, S = 32)
       meets both targets.
   * - Detection accuracy in the GPS timing setup: 6 of the 147 detections
       lie more than one 125 Hz bin or one half-chip from the truth
       (``make trials``)
     - With tiled points the alias of a signal near a point edge, in the
       next point, is only about 2 dB weaker with independent noise and can
       win. The modulo-N exclusion then removes the true cell instead. The
       confirmation pass with shorter segments that would resolve this is
       not built.

Open weaknesses
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The bound from job start to result is not proved formally on the
       top level
     - A bounded check of the whole top reached only 38 to 68 of the about
       390 steps a minimal job needs. The bound is checked in simulation
       (``dv/formal/top_bound``) only.
   * - The abort bound is proved in two parts
     - Every unit is proved idle within 64 cycles of an abort, and the
       sequencer is proved to write the aborted result within 66 cycles.
       Three assumptions of the second proof are not proved: a job load takes
       at most 16 cycles, a capture never meets a running job, and the result
       FIFO has room while a job runs. The abort tests check the whole bound
       in simulation.
   * - Branch coverage of ``mrj_wipeoff`` is 80% in ``make coverage``
     - Verilator 5.052 counts a ``case`` arm that ends in ``return`` as never
       taken. The arms of the sample-level function are reached by
       ``wipeoff_vectors``. The total (98.8% of branches) meets the target.
   * - The FFT delay lines are flip-flops
     - About 3,400 flip-flops sit in the FFT, most of them in the 63-entry
       delay lines. Moving the two longest lines into SRAM would save area
       but the SRAM margin under the specification's 800 Kbit is only
       4,096 bits.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The gate-level test of the synthesized netlist started from unknown
       values, and sign-off DRC and LVS of the layout
     - ``make pnr`` routes the 32-branch build, times it at both corners and
       proves the routed netlist equal to the RTL, but no gate-level
       simulation and no KLayout DRC or LVS run was done.
   * - The confirmation pass for tiled detections (see the alias entry above)
     - Not designed yet.

Area notes
----------

Hold repair at the fast corner adds about 48,000 buffers (about 14% of the
cell area) in the 32-branch layout, because the repair aims at a 0.2 ns hold
margin. A smaller margin would trade that area for risk, so it was left.
