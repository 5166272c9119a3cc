# Sambar-DSP

Sambar-DSP is a dual-polarization coherent receiver for 200G pluggable optics. It takes four 8-bit ADC
lanes at two samples per symbol and delivers 6-bit max-log LLRs for DP-QPSK and DP-16QAM at 30.72 GBd
on an AXI4-Stream port, with an AXI4-Lite register port for control. It is written in Verilog-2005 for
one 480 MHz core clock in ASAP7 and is parameterized by the number of symbols per cycle `P`.

```
            +------+   +------+   +------+   +------+   +-------+   +------+   +------+   +------+
 adc_xi/xq  |      |   | cdc  |   |      |   |      |   |       |   |      |   |      |   |      |  m_axis
 adc_yi/yq->|  fe  |-->| (1)  |-->|  tr  |-->|  eq  |-->|  foe  |-->| cpr  |-->|  fs  |-->| dmap |-------->
            +------+   +------+   +------+   +------+   +-------+   +------+   +------+   +------+
                          ^          |  tone    ^  taps              | decisions    |
                       +------+      |          |                   |              | frame grid
                       | cdg  |<-----+       +------+               |              v
                       | (1)  |              | eqa  |<--------------+       (all post-interpolator
                       +------+              +------+                        units)
            s_axil <-> ctl: registers, shadow commit, acquisition sequencer, monitors, irq
 (1) metro only
```

## Features

- Lane front end: integer and fractional deskew, DC removal, adaptive Gram-Schmidt I/Q
  orthogonalization, overrange counters.
- Bulk dispersion compensation (metro): 256-point overlap-save FFT and IFFT per polarization with
  double-buffered coefficient banks swapped at a block boundary, and a quadratic-phase coefficient
  generator that steps setting changes.
- Timing recovery: Godard clock-tone detector, second-order loop, NCO and cubic Farrow interpolator
  with an elastic buffer that emits `P + 1`-symbol beats tagged with a 32-bit symbol index.
- 2x2 T/2-spaced butterfly equalizer (15 taps metro, 31 campus) with block CMA, RDE and
  decision-directed adaptation.
- Fourth-power coarse frequency estimate with fine tracking, two-stage blind phase search with unwrap
  and pilot-aided slip detection, training-based frame sync with frame-number read, and a max-log
  demapper with noise-variance scaling.
- Control: AXI4-Lite registers, frame-scheduled commits of modulation, tap count and step size,
  an acquisition sequencer, a datapath soft reset and interrupts.

The specification is in `doc/`: `interface.rst` (ports, registers, resets), `frame.rst` (frame format),
`units/*.rst` (each unit bit-exactly), `verification.rst` (test plan) and `design_review.rst`.
Software includes `sw/sbr_regs.h`.

## Layout of the repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one folder per unit, shared include files in `rtl/include`, primitives in `rtl/common`, one `.f` list per shipped build (`sbr_metro_p8.f`, `sbr_metro_p64.f`, `sbr_campus_p8.f`, `sbr_campus_p64.f`) |
| `dv/` | Unit testbenches (`dv/unit`), bound checkers (`dv/checkers`), the C++ Verilator harness with channel and reference models (`dv/top`), the float receiver (`dv/float`), mutants (`dv/mutants`) |
| `doc/` | Specification and review record |
| `syn/` | Lint and elaboration scripts and lint waivers |
| `sw/` | Register header |

## Building and testing

The flow image provides Verilator 5.052, slang, Yosys with `read_slang`, g++ and Python 3 with NumPy.
SciPy is installed by `.ci/run` if it is missing.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the four shipped builds; waivers with reasons in `syn/lint_waivers.vlt` |
| `make test` | Every unit test and top-level test, printing one PASS or FAIL line each and a tally |
| `make elab` | Yosys reads the P = 8 builds flat and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make elab-full` | The same check on all four shipped builds, the P = 64 ones module by module (outside CI) |
| `make mutants` | Runs the mutants of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units.txt` |
| `make synth` | Bottom-up synthesis and OpenSTA timing of the P = 64 builds (hours; outside CI) |
| `make pnr` | The stock OpenROAD flow on one unit at P = 8, `sbr_ctl` by default (outside CI) |

`.ci/run` runs `make lint`, `make test`, `make elab` and `make mutants`.

## Measured results

All figures are from the P = 8 metro build in simulation unless a row says otherwise. Nothing has
been laid out, so no area, clock or power figure is claimed.

| Check | Result | Measured by |
| --- | --- | --- |
| Unit tests (22 folders under `dv/unit`, bit-exact against models in the testbenches) | all pass | `make test` |
| Channel model self-checks (10 impairments) | all pass | `make test` (`dv/top/run_top.sh`) |
| Top-level unit-boundary comparison against the reference model | fe, cdc, cdg, tr, eq, eqa, foe, cpr and dmap match bit-exactly on a DP-16QAM run to tracking; fs differs in the cycle of its lock flag | `make test` (`top_model_*`) |
| Reference model self-checks (48, closed loop at P = 8 to 64, metro and campus) | all pass | `make test` (`dv/model/run_model_tests.sh`) |
| Register map through the AXI4-Lite port | pass | `make test` (`top_registers`) |
| Acquisition with known dispersion, AWGN | first LLR frame after 190,424 symbols (QPSK) and 144,104 symbols (16QAM), limit 2^18 | `make test` (`top_awgn_qpsk`, `top_awgn_16qam`) |
| Target 1, DP-QPSK in AWGN at the Es/N0 of theoretical BER 1e-2 (7.33 dB), 16 frames | BER 1.147e-2, 0.196 dB from theory (target 0.2 dB) | `make test` (`top_awgn_qpsk`) |
| Target 1, DP-16QAM in AWGN at 13.90 dB, 16 frames | BER 1.86e-2, 1.05 dB from theory (target 0.2 dB) | `make test` (`top_awgn_16qam`) |
| Float receiver penalty at BER 1e-2 | 0.13 dB (QPSK), 0.17 dB (16QAM) | `dv/float/penalty.py` |
| Mutants, 30 one-line faults over all eleven units | 24 killed by their unit tests, 5 proved equivalent (`dv/mutants/equivalent.tsv`), 1 waived (`dv/mutants/waivers.tsv`) | `make mutants`, `make mutant-proofs` |
| Lint, four shipped builds | clean, waivers with reasons in `syn/lint_waivers.vlt` | `make lint` |
| Elaboration, metro and campus at P = 8 | no latch, loop, undriven or multiply driven net | `make elab` |
| Elaboration, campus at P = 64 | clean (17 minutes, 13.5 GB) | `make elab-full` |
| Synthesis and timing at 480 MHz, slow corner, 11 units at P = 8 and fe, cdg, tr at P = 64 | every unit meets setup except tr (-132 ps from the unregistered `ctl_tr_ki` port budget, and -24.5 ps in the clock-tone adder at P = 64); cpr not finished | `make synth` (partial run, see `doc/implementation.rst`) |

## Known issues

Each line is a missed target, a failing test that stays in the suite, or a feature not built yet.
Failing tests listed in `dv/tests/known_failures.txt` are reported by `make test` as known failures.

- `top_awgn_16qam` fails: DP-16QAM BER 1.86e-2 where theory gives 1e-2, a 1.05 dB penalty against
  the 0.2 dB target. The equalizer settles 0.3 to 0.6 dB below the input SNR, no gain correction is
  applied before decisions, and the carrier-phase stage costs 0.1 to 0.2 dB.
- `top_awgn_qpsk` passes with 0.196 dB against the 0.2 dB target, so it has almost no margin.
- Target 1 is measured over 16 frames (65,536 symbols per polarization), not the 2^20 symbols that
  the requirement names, and not yet against the float model on the same channel record.
- Targets 2 (combined impairments), 3 (reconfiguration under traffic) and 4 with the blind scan are
  not yet measured. No top-level test covers a swapped, conjugated or quadrant-rotated link, reset
  or soft reset in traffic, ADC-valid drops or interrupts.
- Nothing runs at the top level at P = 64 in CI. Unit tests at P = 64 exist for cpr and ctl only.
- Campus is linted and elaborated, and its equalizer has a unit test, but it has not run at the top
  level. Its clock-tone detector does not yet use the dispersion-matched lag of the design review
  (row B4), so timing may not lock near 1,000 ps/nm.
- Polarizations that converge to different symbol delays are detected and reported
  (`FS_STATUS.POL_SKEW`) but not aligned, so frame lock is not reached on such a link (row B3).
- Timing recovery pull-in at Es/N0 7.3 dB takes up to 16,624 symbols at P = 8 and 21,440 at P = 64
  from a half-symbol start, over the 2^14 budget of the acquisition plan.
- The dispersion compensator uses full-band coefficients, and at 5,000 ps/nm the response wraps into
  the kept output, which limits the path SNR to about 31 dB.
- After a rollback the adaptation unit sends the snapshot values of taps that a smaller committed
  tap count has made inactive in one tap load. The equalizer masks them, so the output is not
  affected, but the documented invariant is broken for that load.
- Divergence is detected from the error power only, not from the tap energy.
- Blind adaptation (CMA and RDE) uses a step four times larger than the committed one. With the
  reset step size (mu = 8) that is past the conservative stability bound of the adaptation
  document at P = 8 (mu of 9 or more), although no divergence was seen at P = 8. At P = 64 the
  document asks software to commit mu of 12 or more, and the reset value is not changed by P.
- RDE is passed through in its minimum dwell by default, because entering it at the SNR that CMA
  reaches pulled the equalizer gain down to about 0.82 and broke carrier-phase lock on 16QAM.
- The coarse frequency estimator returns about +2.13 GHz on all-zero input. The sequencer starts it
  only after data flows.
- Timing recovery misses setup by 132 ps on the path from the `ctl_tr_ki` and `ctl_tr_kp` ports
  through the gain shift into the loop-filter add (timed with a 30% port budget), and by 24.5 ps at
  P = 64 in the ten-operand accumulate of the clock-tone detector.
- `make synth` has run for 11 units at P = 8 and three at P = 64 only. cdc, eq, eqa, foe, cpr, fs,
  dmap and ctl at P = 64 and cpr at any size have not finished. `make pnr` on sbr_ctl at P = 8 was
  stopped during detailed routing, so no routed result, netlist test or hold figure after routing
  exists.
- Coverage and formal proofs are not built yet.
- `make elab` in CI checks the P = 8 builds only, because Yosys needs over 13 GB for a P = 64 build.
  The metro P = 64 build has not completed `make elab-full`.
- Several unit tests build for 2 to 5 minutes, and CI takes longer than the ten minutes it aims at.
