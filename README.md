# Marjoram-ACQ

Marjoram-ACQ is a GNSS acquisition engine for a single-chip LEO receiver. It
stores one capture of 2-bit I/Q samples and searches it many times at one
sample per clock: 256 half-chip correlator branches integrate short segments
coherently, one FFT over the segments resolves the residual frequency, and
the power is accumulated over repeats and SCPC halves before the peak and
noise detection. Firmware drives it through APB4 registers and a job queue.
The target is IHP SG13G2 at 81.84 MHz.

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
| `rtl/` | SystemVerilog, one folder a unit, and the build lists `product.f` (256 branches), `pnr.f` (32 branches) and `formal.f` (8 branches, 4 segments) |
| `dv/` | Bit-true Python model (`dv/model`), unit and top-level testbenches, test cases and the mutant table |
| `doc/` | Interface specification, design description, design review, known issues |
| `syn/` | Constraints for synthesis and layout |
| `formal/` | Proof harnesses and their task files |
| `tools/` | Flow tool commands and versions (see `tools/README.rst`) |
| `sw/` | C register header |

## Running

```
make lint      # Verilator -Wall and slang on the three builds
make test      # model self-tests, unit and top-level testbenches
make elab      # elaboration checks of the three builds
make synth     # synthesis of the product build, flip-flop and SRAM figures
make gps-cycles  # the GPS search on the product build, cycles against 7.2 M
make trials    # detection and false-alarm trials on the model
make formal    # SymbiYosys proofs on the 8-branch build
make coverage  # line and branch coverage from Verilator runs of every test
make pnr       # layout of the 32-branch build, timing at both corners, equivalence
make mutants   # the mutant table, each mutant against its test
```

`.ci/run` installs the Python packages into `build/venv` and runs `make lint`,
`make elab`, `make formal`, `make mutants`, `make coverage` and `make test`.
The flow tools and their versions are listed in `tools/README.rst`; outside
`tools/` the repository speaks only of synthesis, the router and the
simulator.

## Measured results

Every figure names the make target that measured it. Limits are the
specification's. Open items are listed in `doc/known_issues.rst`.

| Figure | Measured | Limit | Target |
| --- | --- | --- | --- |
| GPS L1 C/A search (2,046 half-chip phases, 42 points and 2 guard points, 16 x 1,023 samples, N = 16), cycles from job start to result | 6,050,601, result equal to the model | 7,200,000 | `make gps-cycles` |
| Detection at 38 dB-Hz, trial setup (M = 512, L = 32, N = 64, S = 32, 43 points), 200 signal and 200 noise-only trials | 97.0% detected, 0 false alarms, every detection within one 125 Hz bin and one half-chip | at least 90%, at most 1% | `make trials` |
| Detection at 38 dB-Hz, GPS timing setup (M = 1,023, L = 16, N = 16, tiled) | 73.5% detected, 5% false alarms, 141 of 147 detections within one bin and one half-chip | at least 90%, at most 1% | `make trials` |
| FFT SQNR on random full-scale input against numpy.fft | 72.5 to 74.5 dB (N = 16), 67.0 to 68.3 dB (N = 32), 64.4 to 65.2 dB (N = 64) | at least 35 dB | `make test` (`fft_mixed`) |
| Flip-flops of one correlator branch | 34 | 36 | `make synth` |
| Flip-flops of the array (branches and shift line) per branch | 36.00 | 36 | `make synth` |
| SRAM | 815,104 bits in 14 macros | 819,200 bits (800 Kbit) | `make synth` |
| Setup slack at 81.84 MHz, slow corner, layout estimate of the flattened run (before repair with ideal clocks: -1.41 ns on 66 endpoints) | +0.15 ns | 0 | `make synth` |
| Cell area of the product build, slow corner | 5.50 mm2 (157,452 cells), of which 3.19 mm2 SRAM | none given | `make synth` |
| Layout of the 32-branch build (IHP SG13G2, 2.8 mm square die, 302,663 cells and 5 SRAM macros): routed nets, router DRC violations | 295,562 of 295,562 routed, 0 violations, 0 wiring opens | all routed, 0 | `make pnr` |
| Layout of the 32-branch build: worst setup and hold slack at 81.84 MHz | setup +2.55 ns (slow), +6.02 ns (fast); hold +0.39 ns (slow), +0.13 ns (fast) | 0 | `make pnr` |
| Routed netlist of the 32-branch build against the RTL | equivalent | equivalent | `make pnr` |
| Line and branch coverage of `rtl/` | 99.7% lines, 98.8% branches | 90% | `make coverage` |
| Formal proofs on the 8-branch build | 15 of 15 tasks proved or covered | all | `make formal` |
| Mutants | 30 of 30 killed | at most 2 waived | `make mutants` |

The detection trials use a complex baseband model: a GPS C/A signal with
code Doppler, complex white Gaussian noise over the sampling bandwidth (equal
to the sample rate, 2.046 MHz), C/N0 defined against the noise density of that
bandwidth, and 2-bit quantization of each component with the magnitude
threshold at one noise standard deviation. They run outside CI (about 17
minutes on 8 processes). The GPS timing case runs outside CI as well, because
its Verilator build and run take about 5 minutes; the same testbench runs the
shorter top-level cases in CI.
