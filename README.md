# Marjoram-ACQ

Marjoram-ACQ is a GNSS acquisition engine for a single-chip LEO receiver. It
stores one capture of 2-bit I/Q samples and searches it many times at one
sample per clock: 256 half-chip correlator branches integrate short segments
coherently, one FFT over the segments resolves the residual frequency, and
the power is accumulated over repeats and SCPC halves before the peak and
noise detection. Firmware drives it through APB4 registers and a job queue.
The target is IHP SG13G2 at 81.84 MHz.

This is release 1.0 of the acquisition engine. The same repository also holds
a 64-channel tracking engine (`mrj_trk_*`), which is under construction and
not part of the release (see "Tracking engine" below).

```
                 +-------------+    +-------------+    +-------------+    +---------+    +-------------+
 sample_i ------>| mrj_capture |--->| mrj_wipeoff |--->|  mrj_corr   |--->| mrj_fft |--->| mrj_noncoh  |
 sample_valid_i  | 64K x 4 buf |    | carrier NCO |    | 256 branches|    | SDF     |    | power, RMW  |
                 | time tag    |    | code NCO    |    | 8 banks     |    | 16..64  |    | top 4 peaks |
                 | replay      |    +------+------+    | reader      |    | points  |    | noise floor |
                 +------^------+           | steps     +------^------+    +---------+    +------+------+
                        |                  v                  | replica                         | result
                        |           +-------------+           |                                 |
                        |           | mrj_codegen |-----------+                                 |
                        |           | LFSR, Weil, |                                             |
                        |           | memory code,|                                             |
                        |           | shift line  |                                             |
                        |           +------^------+                                             |
                        |                  |                                                    v
                 +------+------------------+----------------------------------------------------+------+
 APB4 <--------->| mrj_ctrl: registers, job queue, sequencer (pass and slot commands), result FIFO, irq  |---> irq_o
                 +----------------------------------------------------------------------------------------+
```

## Features

- Code sources: two programmable 14-stage LFSRs, Weil codes from a residue
  table built on chip, and a 4,096-chip memory code loaded over APB.
- BOC(1,1) sine or cosine sub-carrier, and SCPC for unambiguous BOC search.
- Per-job modes: samples per chip, segment length M (32 to 4,096), segment
  count L (up to 64), FFT size N (16, 32, 64), frequency grid, code-phase
  window, repeats and thresholds.
- Eight-entry job queue, four-entry result FIFO, abort and flush.
- The register map, the arithmetic and every outcome seen at the ports are
  specified in `doc/interface.rst`. `sw/mrj_regs.h` is the C register header.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog, one folder a unit, and the build lists `product.f` (256 branches), `pnr.f` (32 branches) and `formal.f` (8 branches, 4 segments); the tracking engine in `rtl/trk/` with `trk_product.f` (64 channels, 20 lanes), `trk_pnr.f` (8 channels) and `trk_formal.f` (4 channels, 2 lanes) |
| `dv/` | Bit-true Python models (`dv/model`, and `dv/trk_model` for the tracking engine), unit and top-level testbenches, the gate-level testbench (`dv/gates`), test cases and the mutant table |
| `doc/` | Interface specification, design description, design review, known issues, and the tracking engine's interface specification, design description and design review |
| `syn/` | Constraints for synthesis and layout |
| `formal/` | Proof harnesses and their task files |
| `tools/` | Flow tool commands and versions (see `tools/README.rst`) |
| `sw/` | C register headers `mrj_regs.h` and `mrj_trk_regs.h` |

## Running

```
make lint      # Verilator -Wall and slang on the three builds of each engine
make test      # model self-tests, unit and top-level testbenches
make elab      # elaboration checks of the three builds of each engine
make synth     # synthesis of both product builds, flip-flop and SRAM figures
make gates     # the synthesized product netlist in the simulator: reset from unknown state and one GPS case
make gps-cycles  # the two GPS searches on the product build, cycles against 7.2 M
make trials    # detection and false-alarm trials on the model
make trk-trials  # lock, hold and sync trials of the tracking engine's model
make formal    # SymbiYosys proofs on the 8-branch build
make coverage  # line and branch coverage from Verilator runs of every test
make pnr       # layout of the 32-branch build, timing at both corners, equivalence
make mutants   # the mutant table, each mutant against its test
```

`.ci/run` installs the Python packages into `build/venv` and runs `make lint`,
`make elab`, `make formal`, `make mutants`, `make coverage` and `make test`.
`make synth`, `make gates`, `make gps-cycles`, `make trials`, `make trk-trials`
and `make pnr` run outside CI.
The flow tools and their versions are listed in `tools/README.rst`; outside
`tools/` the repository speaks only of synthesis, the router and the
simulator.

## Measured results

Every figure names the make target that measured it. Limits are the
specification's. Open items are listed in `doc/known_issues.rst`.

| Figure | Measured | Limit | Target |
| --- | --- | --- | --- |
| GPS L1 C/A search (2,046 half-chip phases, 42 points and 2 guard points, 16 x 1,023 samples, N = 16), cycles from job start to result | 6,050,603, result equal to the model | 7,200,000 | `make gps-cycles` (`gps_timing`) |
| GPS L1 C/A search in the trial setup (2,046 half-chip phases, 43 points with S = 32, 32 x 512 samples, N = 64), cycles from job start to result | 6,155,338, result equal to the model | 7,200,000 | `make gps-cycles` (`gps_trial`) |
| Detection at 38 dB-Hz, trial setup (M = 512, L = 32, N = 64, S = 32, 43 points), 200 signal and 200 noise-only trials | 97.0% detected, 0 false alarms, every detection within one 125 Hz bin and one half-chip | at least 90%, at most 1% | `make trials` |
| Detection at 38 dB-Hz, GPS timing setup (M = 1,023, L = 16, N = 16, tiled), 200 signal and 200 noise-only trials, threshold set on 5,000 noise-only searches | 64.5% detected (129 of 200), 0.5% false alarms (1 of 200), 126 of 129 detections within one bin and one half-chip | at least 90%, at most 1% | `make trials` |
| FFT SQNR on random full-scale input against numpy.fft | 72.5 to 74.5 dB (N = 16), 67.0 to 68.3 dB (N = 32), 64.4 to 65.2 dB (N = 64) | at least 35 dB | `make test` (`fft_mixed`) |
| Flip-flops of one correlator branch | 34 | 36 | `make synth` |
| Flip-flops of the array (branches and shift line) per branch | 36.000 | 36 | `make synth` |
| SRAM | 815,104 bits in 14 macros | 819,200 bits (800 Kbit) | `make synth` |
| Setup slack at 81.84 MHz, slow corner, layout estimate of the flattened run (before repair with ideal clocks: -1.60 ns on 66 endpoints) | +0.30 ns | 0 | `make synth` |
| Cell area of the product build, slow corner | 5.50 mm2 (157,366 cells), of which 3.19 mm2 SRAM | none given | `make synth` |
| Layout of the 32-branch build (IHP SG13G2, 2.8 mm square die, 302,474 cells and 5 SRAM macros): routed nets, router DRC violations | 295,360 of 295,360 routed, 0 violations, 0 wiring opens | all routed, 0 | `make pnr` |
| Layout of the 32-branch build: worst setup and hold slack at 81.84 MHz | setup +1.91 ns (slow), +5.69 ns (fast); hold +0.47 ns (slow), +0.07 ns (fast) | 0 | `make pnr` |
| Routed netlist of the 32-branch build against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized product netlist (flat, 157,366 cells, 14 SRAM macros) in the simulator, started from unknown values: control outputs after reset | `pready_o`, `pslverr_o` and `irq_o` known from the release on, first reads return the reset values | known | `make gates` |
| Synthesized product netlist: `top_gps_detect` (three GPS C/A jobs) | 3 of 3 results equal to the model | equal | `make gates` |
| Line and branch coverage of `rtl/`, and the cover points | 96.2% lines (5,767 of 5,996), 94.9% branches (2,561 of 2,699); acquisition units 99.8% and 99.3%, tracking units 93.6% and 92.4%; 88 of 121 cover points hit and the other 33, all of the tracking engine, excluded with their reasons | 90%, every cover point | `make coverage` |
| Formal proofs on the 8-branch build, including the job and abort bounds assembled from unit proofs (see `formal/README.rst`, "Proof chain") | 38 of 38 tasks proved or covered, in under 2 minutes on 8 processors; the prefill bound of Weil and memory codes is checked in simulation only | all | `make formal` |
| Formal proofs of the tracking engine on its formal build (4 channels, 2 lanes; see `formal/README.rst`) | 11 of 12 tasks proved or covered: visit order, records taken once or dropped, pending updates applied once, stale items dropped; the block bound of the visits is not decided (known issue) | all | `make formal` |
| Mutants of the acquisition engine (31 rows) | 30 killed, 1 proved equivalent by eqy (M31, a change to a reduction that only collects unused bits), none waived; M04 is back on its rewritten line (see `dv/mutants/README.rst`) | at most 2 waived | `make mutants` |
| Mutants of the tracking engine (33 rows, every unit in CI) | 30 killed, 3 proved equivalent by eqy (M47 in the aligner's lane context, M48 and M50), none waived; M37, M43 and M55 are back on their rewritten lines, M42 stays out because it does not build | at most 2 waived | `make mutants` |

The detection trials use a complex baseband model: a GPS C/A signal with
code Doppler, complex white Gaussian noise over the sampling bandwidth (equal
to the sample rate, 2.046 MHz), C/N0 defined against the noise density of that
bandwidth, and 2-bit quantization of each component with the magnitude
threshold at one noise standard deviation. They run outside CI: `make trials`
took 73 minutes with 4 processes on a shared 8-core machine, most of it in the
5,000 noise-only searches that set the GPS timing setup's threshold (see
`dv/model/README.rst`). The two GPS cycle cases run outside CI as well,
because each Verilator build and run takes 4 to 6 minutes. The same
testbench runs the shorter top-level cases in CI. `make gates` took about two
minutes, and the layout figures come from one `make pnr` run of 14 minutes
with 4 threads (the flow itself 11 minutes).
`make synth` fails when the acquisition engine misses one of the
specification's limits above; the tracking engine's figures are the plan's
budgets and are only reported.

## Release 1.0

Release 1.0 contains every feature that the specification lists for the
acquisition engine: the C/A path from capture to an APB result, Weil and
memory codes, BOC and SCPC, the grouped dump, the job queue with abort and
flush, and every error and reset case of `doc/interface.rst`. For this
release the following were run on the final RTL of the acquisition engine:
`.ci/run` (lint, elab, formal, mutants, coverage and the test suite),
`make gps-cycles`, `make gates`, `make synth` and `make pnr`. `make trials`
ran on the model before its push check refused tiled points with fewer
segments than FFT points. Neither trial setup pushes such a job. No KLayout
DRC or LVS was run. The job bound of the specification is proved unit by
unit, with one part (the shift-line prefill of Weil and memory codes) checked
in simulation only, and the GPS timing setup misses the detection target. Both
are listed with the other open items in `doc/known_issues.rst`.

## Tracking engine

The 64-channel tracking engine (`mrj_trk_top`) is being built in the same
repository and is not part of release 1.0. It takes the same sample port,
collects samples into blocks of 2,640 cycles, and visits every running
channel once a block at up to 20 samples a clock, so one set of five complex
correlators, one code generator and one loop datapath serve all channels.
Its interface specification is `doc/trk_interface.rst`, its design
description `doc/trk_design.rst`, its design review
`doc/trk_design_review.rst` and its register header `sw/mrj_trk_regs.h`.

```
 sample_i --> mrj_trk_input --lane words--> mrj_trk_corr --records--> mrj_trk_sync --intervals--> mrj_trk_loops
                  ^                           ^      |                     |                          |
                  | reads            visits   |      | steps               | data words               |
               mrj_trk_seq ----------> mrj_trk_codegen (chip window)        v                          |
                  ^                                  ^              mrj_trk_ctrl <-- status ----------+
                  | starts, stops                    | updates            ^       corr <-- updates ---+
                  +------------------- mrj_trk_ctrl -+                    |
                                                                   APB4 <-+--> irq_o
```

All eight units are built and run together at the top level: sample input,
visit sequencer, code generator (LFSR pairs, Weil codes from two residue
tables built on chip, memory codes), correlator with its NCO, sums and
pending-update RAMs, epoch processing (bit sync, secondary-code sync with a
background matcher, data words, coherent intervals), the loops (FLL-aided
PLL, carrier-aided DLL, bump jumping, lock and C/N0 detectors) and the APB
control unit. The top-level testbench `dv/trk_tb/tb_trk_top.sv` replays cases
of the bit-true model `dv/trk_model` and compares every record, interval,
loop update, data word, measurement and register response with it. The
cases cover GPS L1 C/A closed loop to bit sync and data words, the other
signals (`dv/trk_tb/signals/tests.yaml`: B1I, C/A, E1C and B1C at plus and
minus 42 kHz, GLONASS L1OF, B1I with NH20, E1B, E1C and the L1C and B1C
pilots with secondary sync, bump jumping from the BOC side peak, and 48
pilots searching while 16 C/A channels cut in one block), and channel
control (starts, stops, restarts with run tags, refusals, TIC cases, resets,
APB accesses racing visits, the data FIFO, overruns and random traffic).
The ordering rules are proved on the formal build (`formal/README.rst`).
What is still missing or missed is in `doc/known_issues.rst`.

| Figure | Measured | Limit | Target |
| --- | --- | --- | --- |
| C/A channel from 150 Hz and half a chip off to bit sync, phase lock and a data word, against the model | equal to the model; bit sync at 75 ms, phase lock at 171 ms | equal | `make test` (`trk_top_ca_lock`) |
| Visits of one block, 64 channels whose epochs all end in one block, at the top | 2,191 cycles (83% of 2,640) | 2,244 (the plan's 85%), 2,192 (the specification's bound) | `make test` (`trk_top_full`) |
| Record write to update write, same case | 6,918 cycles | 16,384 (the specification's bound) | `make test` (`trk_top_full`) |
| 48 pilots searching 1,800-chip secondary codes and 16 C/A channels, every epoch cut in one block | all 48 in secondary sync at the epoch the model predicts, no overrun; record to update 7,464 cycles; visits 2,191 cycles a block | 16,384 and 2,192 (the specification's bounds) | `make test` (`trk_sig_secondary_load`) |
| Residue-table builds, from the `TABLE_BUILD` write to the first poll that shows the build done (8-channel build, 4.092 Msps) | 10,223 and 10,243 at once: 6,130 to 6,150 cycles; 10,007: 6,014 to 6,034 cycles | 6,167, 6,177 and 6,059 (the specification's bound) | `make test` (`trk_top_tables`, which holds each build to its bound within one sample; the ranges come from runs of the same case with a stricter expectation, `gen_trk_table_cases.py --probe`) |
| SRAM of the product build (64 channels, 20 lanes) | 348,160 bits in 48 macros | 327,680 (the plan's budget), missed | `make synth` |
| Flip-flops of the product build | 16,670 | 12,000 (the plan's budget), missed | `make synth` |
| Setup slack at 81.84 MHz, slow corner, layout estimate of the flat run | +0.29 ns (4.85 mm2, 149,970 cells) | 0 | `make synth` |
| C/A phase lock within 300 ms at 38 dB-Hz from up to 150 Hz and half a chip off, 200 model trials | 195 (97.5%) | at least 95% (the plan's) | `make trk-trials` |
| C/A bit sync within 3 s at 38 dB-Hz with the right boundary, same trials | 200 (100%) | at least 99% (the plan's) | `make trk-trials` |
| C/A lock held for 10 s at 30 dB-Hz with 100 Hz/s of Doppler rate, 100 model trials | 99 (99.0%) | at least 95% (the plan's) | `make trk-trials` |
| E1C phase lock within 300 ms from up to 150 Hz and a quarter chip off, one channel, 200 model trials | 70 (35.0%), missed | at least 95% (the plan's) | `make trk-trials` |
| E1C secondary sync within 400 ms with the right phase, same trials | 80 (40.0%), missed | at least 99% (the plan's) | `make trk-trials` |
| E1C started on four channels 75 Hz apart, the first to sync kept, same signals | lock 176 (88.0%), missed; secondary sync 199 (99.5%) | at least 95% and 99% (the plan's) | `make trk-trials` |

The trials run the bit-true model with the acquisition trials' signal, noise
and 2-bit quantization model and the loop settings of
`dv/trk_model/trial_settings.py`, described in `dv/trk_model/README.rst`.
They run outside CI: `make trk-trials` took 58 minutes with 3 processes on a
shared 8-core machine. The misses and their
causes are in `doc/known_issues.rst`.

