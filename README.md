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
- Bulk dispersion compensation (metro): 256-point overlap-save FFT and IFFT per polarization in
  radix-2^3 groups, with double-buffered coefficient banks swapped at a block boundary, and a
  quadratic-phase coefficient generator, limited to the signal band, that steps setting changes
  under traffic and loads the acquisition setting in one step.
- Timing recovery: Godard clock-tone detector, second-order loop with wider gains until lock, NCO
  and cubic Farrow interpolator with an elastic buffer that emits `P + 1`-symbol beats tagged with a
  32-bit symbol index.
- 2x2 T/2-spaced butterfly equalizer (15 taps metro, 31 campus) with block CMA and decision-directed
  adaptation (RDE selectable), a matched-filter start, an acquisition and a tracking step, gain
  correction of the decision-directed error, rollback, singularity recovery and a tap shift that
  aligns the two polarizations.
- Fourth-power coarse frequency estimate with fine tracking, two-stage blind phase search with unwrap
  and pilot-aided slip correction, training-based frame sync with frame-number read, and a max-log
  demapper with noise-variance scaling.
- Control: AXI4-Lite registers, frame-scheduled commits of modulation, tap count and step sizes,
  an acquisition sequencer, monitors, a datapath soft reset and interrupts.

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
| `make test` | Every unit test, the top-level tests of `dv/top/run_top.sh` and the `control` and `target3` groups, and the reference model self-checks, printing one PASS or FAIL line each and a tally |
| `make elab` | Yosys reads the P = 8 builds flat and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | Runs the mutants of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units.txt` |
| `make control`, `make target3`, `make target4` | One group of control tests each: resets, commits, monitors and interrupts; reconfiguration under traffic (target 3); acquisition and relock (target 4) |
| `make target1`, `make target2` | Targets 1 and 2 over 2^20 symbols per point at five Es/N0 points, with the float receiver on the same channel records (outside CI, 10 to 20 minutes each) |
| `make test-campus` | The top-level tests on the campus build and its dispersion, latency and register tests (outside CI, about 10 to 13 minutes) |
| `make elab-full` | The elaboration check on all four shipped builds, the P = 64 ones module by module (outside CI) |
| `make synth` | Bottom-up synthesis and OpenSTA timing of the P = 64 builds (hours; outside CI) |
| `make pnr` | The stock OpenROAD flow on one unit at P = 8, `sbr_ctl` by default (outside CI, about two hours) |

`.ci/run` runs `make lint` and `make elab` beside `make test`, then `make mutants`. `make target1`,
`make target2`, `make target4` and `make test-campus` stay outside CI because of their run time.

## Measured results

All figures are from the P = 8 metro build in simulation unless a row says otherwise. Only the
control unit has been laid out, so no area, clock or power figure is claimed for the block.

| Check | Result | Measured by |
| --- | --- | --- |
| Unit tests (24 folders under `dv/unit`, bit-exact against models in the testbenches) | all pass except `tr_p64` (timing pull-in at P = 64, listed below) | `make test` |
| Channel model self-checks (11) | all pass | `make test` (`dv/top/run_top.sh`) |
| Top-level unit-boundary comparison against the reference model | all ten units match bit-exactly on a DP-QPSK run to tracking | `make test` (`top_model_*`) |
| The same comparison on other settings | all ten units match on DP-16QAM, with 40 ps of DGD and 9 active taps (one tap shift), and with 40 ps and -3,000 ps/nm | `+test=model` with `+mod=1`, `+dgd_ps`, `+ntaps` and `+cd_ps_nm`, run by hand |
| Every LLR beat against the closed-loop reference model | equal for four frames of DP-QPSK and of DP-16QAM | `make test` (`top_model_chain`) |
| Reference model self-checks (55, closed loop at P = 8 to 64, metro and campus) | all pass | `make test` (`dv/model/run_model_tests.sh`) |
| Register map, resets and commits through the AXI4-Lite port | `top_registers`, `top_reset_traffic`, `top_soft_reset`, `top_commit_corners`, `top_interrupts`, `top_monitors` pass | `make test` (`make control`) |
| Each impairment alone (dispersion 0, +-2,500, +-5,000 ps/nm, 200 kHz, +-2 GHz, +-200 ppm, 50 krad/s), offsets at and past +-2.5 GHz, all 16 swap, conjugation and quadrant transforms of the link | all 33 pass | `make test` (`top_imp_*`, `top_foe_*`, `top_ambiguity_*`) |
| Differential group delay of 1.23 symbols | skew found, one tap shift, frames in sequence | `make test` (`top_dgd`) |
| Target 1, DP-QPSK, 2^20 symbols per point | 0.164 dB from theory (target 0.2 dB), 0.025 dB from the float receiver (target 0.1 dB) | `make target1` |
| Target 1, DP-16QAM, 2^20 symbols per point | 0.233 dB from theory (target 0.2 dB, missed), 0.055 dB from the float receiver (target 0.1 dB) | `make target1` |
| Target 2, DP-16QAM with all impairments, 2^20 symbols per point | 0.757 dB from the float receiver's AWGN result (target 0.5 dB, missed) | `make target2` |
| Target 3, reconfiguration under traffic | 21 modulation switches, 37 tap-count and step-size commits, 20 dispersion changes of 400 ps/nm in 50 ps/nm steps: no lost, repeated or shifted symbol, no slip | `make target3` (`top_mod_switch`, `top_taps_step`, `top_cd_change`) |
| Target 4, acquisition from reset at 0, +-2,500 and +-5,000 ps/nm (DP-QPSK and DP-16QAM) and with the blind scan at three dispersions, and relock | all 14 pass, worst 179,056 symbols with known dispersion (limit 2^18), 1,273,920 with the scan (limit 2^21) | `make target4` |
| Latency, ADC to LLR port | metro 219 to 220 cycles (limit 217 to 222), campus 113 cycles (limit 110 to 115) | `make test` (`top_latency`), `make test-campus` |
| Mutants, 30 one-line faults over all eleven units | 24 killed by their unit tests, 5 proved equivalent (`dv/mutants/equivalent.tsv`), 1 waived (`dv/mutants/waivers.tsv`) | `make mutants`, `make mutant-proofs` |
| Lint, four shipped builds | clean, waivers with reasons in `syn/lint_waivers.vlt` | `make lint` |
| Elaboration, metro and campus at P = 8 | no latch, loop, undriven or multiply driven net | `make elab` |
| Elaboration, campus at P = 64 | clean (17 minutes, 13.5 GB) | `make elab-full` |
| Layout of `sbr_ctl` at P = 8 | every net routed, no routing violation, setup slack 800 ps at the slow corner, hold slack 18.4 ps (9,060 cells) | `make pnr` (see `doc/implementation.rst`) |
| Equalizer area, P = 8 | 1,038,134 cells and 35,624 flip-flops (metro), from 1,185,786 and 162,756 | `make synth` flow on `sbr_eq` (`doc/implementation.rst`) |
| Synthesis and timing at 480 MHz, slow corner, 11 units at P = 8 and fe, cdg, tr at P = 64 | every unit met setup except tr, whose two failing paths have since been registered and split but not timed again; cpr not finished | `make synth` (partial run, see `doc/implementation.rst`) |

## Known issues

Each line is a missed target, a failing test that stays in the suite, or a feature not built yet.
Failing tests listed in `dv/tests/known_failures.txt` are reported by `make test` as known failures.

- Target 1 misses on DP-16QAM: over 2^20 symbols per point the receiver reaches BER 1e-2 at
  14.135 dB, 0.233 dB from theory against the 0.2 dB target (`make target1`). It is 0.055 dB from
  the float receiver, which itself is 0.18 dB from theory. The equalizer output stays about 0.3 dB
  below the best 15-tap equalizer of its own input at every step size tried, and carrier phase
  costs about 0.1 dB. `top_awgn_16qam` (16 frames, seed 4) measures 0.35 dB and fails.
- Target 2 misses: DP-16QAM with all target 2 impairments reaches BER 1e-2 at 14.837 dB, 0.757 dB
  above the float receiver's AWGN result against the 0.5 dB target (`make target2`). The impairments
  cost about 0.7 dB against the receiver's own AWGN result, where they cost about 0.3 dB (0.666 dB
  in all) before the adaptation moved to a tracking step 16 times smaller after convergence. A
  tracking step too slow for the 50 krad/s polarization rotation is the likely cause, not yet
  confirmed.
- Timing recovery pull-in at Es/N0 7.3 dB is inside the 2^14-symbol plan at P = 8 (slowest 6,392
  symbols in `tr_p8`) but not at P = 64, where the 17-cycle loop delay leaves no room for wider
  acquisition gains. `tr_p64` fails: 1 of 24 pull-ins exceeds 2^14 symbols and 1 loses lock once.
- `top_dgd_2p5` fails: with 2.5 symbols of DGD timing recovery never locks, so frame sync and the
  tap shift are not reached. 1.23 symbols (`top_dgd`) passes.
- Campus (`make test-campus`): `top_campus_awgn_qpsk` (0.25 dB) and `top_campus_awgn_16qam`
  (1.24 dB) miss target 1. `top_campus_cd_p1000` and `top_campus_cd_m1000` fail because the
  dispersion-matched clock tone of review row B4 is not built. `top_campus_cd_m500` failed on a
  polarization skew before the tap shift was built and has not been run since.
  `top_campus_model_dmap` compares no beat because campus locks after the 20,000 cycles of the run.
  These were measured before the adaptation changes of this release.
- The register map has no field for the ambiguity state (swap, conjugation, quadrants), so
  `top_ambiguity_*` reads the frame grid through the harness.
- Divergence is detected from the error power only. A tap-energy test was built and removed again,
  because with one source on both inputs it rolled back every period and starved the singularity
  detector.
- The coarse frequency estimator returns about +2.13 GHz on all-zero input. The sequencer starts it
  only after data flows.
- Nothing runs at the top level at P = 64. Unit tests at P = 64 exist for cpr, ctl and tr.
- `make synth` has run for 11 units at P = 8 and three at P = 64 only, before the timing-recovery
  fixes and the compensator and equalizer regrouping. cdc, eq, eqa, foe, cpr, fs, dmap and ctl at
  P = 64 and cpr at any size have not finished. The layout of `sbr_ctl` predates the control
  changes of this release, and the gate-level test of its routed netlist has not been run.
- Coverage and formal proofs are not built yet.
- `make elab` in CI checks the P = 8 builds only, because Yosys needs over 13 GB for a P = 64 build.
  The metro P = 64 build has not completed `make elab-full`.
- `.ci/run` took 38 minutes on 8 cores, part of it beside other simulations, over the ten minutes
  it aims at. Most of it is the top-level harness build and runs and the 30 mutant builds.
